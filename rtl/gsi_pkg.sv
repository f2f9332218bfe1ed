// Shared types, widths and encodings of the instruction fetch unit
package gsi_pkg;

  // address geometry
  localparam int unsigned XLEN = 32;
  localparam int unsigned PC_W = 31;  // parcel address, byte address bits 31:1
  localparam int unsigned PKT_W = 28;  // packet address, byte address bits 31:4
  localparam int unsigned PARCEL_BITS = 16;
  localparam int unsigned PACKET_BYTES = 16;
  localparam int unsigned PACKET_BITS = 128;
  localparam int unsigned PACKET_PARCELS = 8;
  localparam int unsigned BLOCK_BYTES = 32;
  localparam int unsigned BLOCK_PACKETS = 2;
  localparam int unsigned LINE_BYTES = 32;

  // bundle geometry
  localparam int unsigned SLOT_BITS = 32;
  localparam int unsigned MAX_SLOTS = 4;
  localparam int unsigned MAX_PARCELS = 9;
  localparam int unsigned MIN_PARCELS = 2;

  // queue and table sizes
  localparam int unsigned FTQ_DEPTH = 8;
  localparam int unsigned FTQ_IDX_W = 3;
  localparam int unsigned BUF_PACKETS = 4;
  localparam int unsigned INFLIGHT_DEPTH = 16;
  localparam int unsigned INFLIGHT_IDX_W = 4;
  localparam int unsigned BTB_SETS = 64;
  localparam int unsigned BTB_WAYS = 2;
  localparam int unsigned BTB_SET_W = 6;
  localparam int unsigned BTB_TAG_W = 12;
  localparam int unsigned GHR_W = 10;
  localparam int unsigned GSHARE_ENTRIES = 1024;
  localparam int unsigned RAS_DEPTH = 8;
  localparam int unsigned RAS_PTR_W = 3;
  localparam int unsigned LOOP_LEVELS = 3;
  localparam int unsigned LOOP_COUNT_W = 16;
  localparam int unsigned LOOP_LEN_W = 10;
  localparam int unsigned LOOP_BUF_BUNDLES = 64;
  localparam int unsigned REGIONS = 4;
  localparam int unsigned REGION_IDX_W = 2;
  localparam int unsigned KEY_SLOTS = 2;
  localparam int unsigned KEY_BITS = 128;
  localparam int unsigned DICT_ENTRIES = 256;
  localparam int unsigned DICT_IDX_W = 8;

  // bus widths
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_STRB_W = 8;
  localparam int unsigned AXI_SLV_ID_W = 4;
  localparam int unsigned AXI_MST_ID_W = 2;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef logic [XLEN-1:0] addr_t;
  typedef logic [PC_W-1:0] pc_t;
  typedef logic [PKT_W-1:0] pkt_addr_t;
  typedef logic [2:0] parcel_idx_t;
  typedef logic [3:0] bundle_len_t;
  typedef logic [PARCEL_BITS-1:0] parcel_t;
  typedef logic [PACKET_BITS-1:0] packet_t;
  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [FTQ_IDX_W-1:0] ftq_idx_t;
  typedef logic [GHR_W-1:0] ghr_t;
  typedef logic [RAS_PTR_W-1:0] ras_ptr_t;

  // header parcel, bit 15 first
  typedef enum logic [2:0] {
    CTRL_NONE     = 3'd0,
    CTRL_BRANCH   = 3'd1,
    CTRL_JUMP     = 3'd2,
    CTRL_CALL     = 3'd3,
    CTRL_RETURN   = 3'd4,
    CTRL_INDIRECT = 3'd5,
    CTRL_LOOP     = 3'd6,
    CTRL_RSVD     = 3'd7
  } ctrl_kind_e;

  typedef enum logic [1:0] {
    WAIT_NONE  = 2'd0,
    WAIT_SLEEP = 2'd1,
    WAIT_FRAME = 2'd2,
    WAIT_RSVD  = 2'd3
  } wait_kind_e;

  typedef struct packed {
    logic [1:0] decode;    // 15:14 passed to decode
    logic [1:0] loop_pop;  // 13:12 loop levels left when the transfer is taken
    wait_kind_e wait_kind; // 11:10
    logic       hint;      // 9 static taken hint
    ctrl_kind_e ctrl;      // 8:6
    logic [3:0] cmask;     // 5:2 compressed slots
    logic [1:0] slots_m1;  // 1:0 slot count minus one
  } header_t;

  // direct transfer slot: bits 23:0 signed parcel offset from the bundle address
  localparam int unsigned XFER_OFFSET_W = 24;

  // loop setup slot
  typedef struct packed {
    logic [4:0]              rsvd;      // 31:27 must be zero
    logic                    buffered;  // 26
    logic [LOOP_LEN_W-1:0]   length;    // 25:16 body length in parcels
    logic [LOOP_COUNT_W-1:0] count;     // 15:0
  } loop_slot_t;

  // compressed slot: dictionary index and operand
  typedef struct packed {
    logic [7:0] index;
    logic [7:0] operand;
  } cslot_t;

  typedef enum logic [2:0] {
    FAULT_NONE    = 3'd0,
    FAULT_BUS     = 3'd1,
    FAULT_KEY     = 3'd2,
    FAULT_REGION  = 3'd3,
    FAULT_LOOP    = 3'd4,
    FAULT_ILLEGAL = 3'd5,
    FAULT_ECC     = 3'd6
  } fault_e;

  // region configuration as programmed
  typedef struct packed {
    logic [19:0] base;   // 4 KiB page of the first byte
    logic [19:0] limit;  // 4 KiB page of the last byte
    logic        enable;
    logic        static_mode;
    logic        encrypted;
    logic        key_slot;
    logic [31:0] nonce;
  } region_cfg_t;

  // attributes of one fetched packet
  typedef struct packed {
    logic                    in_tcm;
    logic                    hit;          // an enabled region matched
    logic [REGION_IDX_W-1:0] region;
    logic                    static_mode;
    logic                    encrypted;
    logic                    key_slot;
  } pkt_attr_t;

  // one loop level, as held by the loop stack and the FTG loop predictor
  typedef struct packed {
    logic                    valid;
    logic                    buffered;
    pc_t                     start;
    pc_t                     loop_end;
    logic [LOOP_COUNT_W-1:0] count;
  } loop_level_t;

  typedef loop_level_t [LOOP_LEVELS-1:0] loop_stack_t;

  // predictor state before a block or bundle
  typedef struct packed {
    ghr_t        ghr;
    ras_ptr_t    ras_ptr;
    pc_t         ras_top;
    loop_stack_t lpred;
  } pred_ckpt_t;

  // block as registered in T and allocated in the FTQ
  typedef struct packed {
    pkt_addr_t              pkt;    // first packet of the 32-byte window
    parcel_idx_t            entry;  // first parcel used in the first packet
    pkt_attr_t [1:0]        attr;   // per packet
    pred_ckpt_t             ckpt;   // state before the block
  } block_t;

  // prediction of a block, filled in one cycle after allocation
  typedef struct packed {
    logic        exit_valid;   // the block ends at a predicted taken exit
    logic        exit_second;  // the exit parcel is in the second packet
    parcel_idx_t exit_parcel;  // last parcel of the exit bundle
    ctrl_kind_e  exit_kind;
    logic        exit_loop;    // exit comes from the loop-end predictor
    logic        btb_way;      // way of the predicting BTB entry
    pc_t         target;
  } block_pred_t;

  // a fetch request in stage A
  typedef struct packed {
    pkt_addr_t pkt;   // first packet read
    logic      two;   // the packet after it is read as well
    ftq_idx_t  ftq;   // block the packets belong to
    logic      part;  // 0 first packet of the block, 1 second packet only
  } fetch_req_t;

  // bundle cut by the aligner, held in the raw bundle register (stage X)
  typedef struct packed {
    pc_t                        pc;
    bundle_len_t                len;
    parcel_t [MAX_PARCELS-1:0]  parcels;  // parcel 0 is the header
    fault_e                     fault;
    pc_t                        pred_next;
    logic                       pred_taken;  // pred_next is not the sequential address
    logic                       static_mode;
    logic                       lbuf_en;     // CTRL.LBUF_EN in the cycle the bundle was cut
    logic                       btb_hit;     // a BTB entry predicted this bundle's exit
    logic                       btb_way;
    ftq_idx_t                   ftq;
    pred_ckpt_t                 ckpt;       // state before the bundle
  } raw_bundle_t;

  // delivered bundle, stage D
  typedef struct packed {
    pc_t                        pc;
    bundle_len_t                len;
    header_t                    header;
    slot_t [MAX_SLOTS-1:0]      slot;
    logic [MAX_SLOTS-1:0]       slot_valid;
    fault_e                     fault;
    pc_t                        pred_next;
    logic                       pred_taken;
    logic                       static_mode;
    logic                       lbuf_en;
    logic                       btb_hit;
    logic                       btb_way;
    pred_ckpt_t                 ckpt;
  } bundle_t;

  // restart of the FTG after a redirect or front-end correction
  typedef struct packed {
    pc_t        target;
    pkt_addr_t  target_second;  // the two packets after the target's, summed by the source
    pkt_addr_t  target_third;
    logic       park;       // hold the new block in T until a wake
    logic       keep_live;  // nothing to restore: keep the live predictor state
    pred_ckpt_t ckpt;       // state before the bundle
    logic       apply;      // apply the bundle's own effect on top of ckpt
    ctrl_kind_e kind;
    logic       taken;
    pc_t        pc;         // bundle address
    pc_t        seq_next;   // address after the bundle (return address of a call)
    pc_t        exit_pc;    // last parcel of the bundle
    loop_stack_t lstack;    // loop stack before the bundle
  } restart_t;

  // predictor training from a resolved bundle
  typedef struct packed {
    ctrl_kind_e kind;
    logic       taken;
    pc_t        exit_pc;
    pc_t        target;
    ghr_t       ghr;
    logic       btb_hit;
    logic       btb_way;
    logic       two_packets;  // the bundle starts in the packet before its exit parcel's
  } train_t;

  // expanded bundle stored in the loop buffer
  typedef struct packed {
    pc_t                   pc;
    bundle_len_t           len;
    header_t               header;
    slot_t [MAX_SLOTS-1:0] slot;
    logic [MAX_SLOTS-1:0]  slot_valid;
  } lbuf_entry_t;

  // external path geometry
  localparam int unsigned LINE_BEATS = 4;
  localparam int unsigned BEAT_BYTES = 8;
  localparam int unsigned LINE_ADDR_W = 27;  // byte address bits 31:5
  localparam int unsigned IC_SETS = 128;
  localparam int unsigned IC_SET_W = 7;
  localparam int unsigned IC_WAYS = 2;
  localparam int unsigned IC_TAG_W = 20;  // byte address bits 31:12
  localparam int unsigned XREADS = 4;  // IDs 0 and 1 demand, 2 and 3 prefetch
  localparam int unsigned KS_STAGES = 8;
  localparam int unsigned KS_ROUNDS_PER_STAGE = 4;

  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [1:0] beat_idx_t;
  typedef logic [AXI_MST_ID_W-1:0] xid_t;
  typedef logic [AXI_DATA_W-1:0] beat_t;
  typedef logic [KEY_BITS-1:0] key_t;

  // read that the cache asks the external port to issue
  typedef struct packed {
    xid_t        id;
    line_addr_t  line;
    beat_idx_t   beat;       // critical beat, first on the bus
    logic        encrypted;
    logic        key_slot;
    logic [31:0] nonce;
  } xread_t;

  // decrypted beat handed from the external port to the cache
  typedef struct packed {
    xid_t      id;
    beat_idx_t beat;
    beat_t     data;
    fault_e    fault;  // FAULT_NONE, FAULT_BUS or FAULT_KEY
    logic      last;   // fourth beat of its read
  } xbeat_t;

  // key slot writes from the register block
  typedef struct packed {
    logic        slot;
    logic [1:0]  word;  // 0 k31..k0, 1 k63..k32, 2 k95..k64 (k79..k64 of an 80-bit key), 3 k127..k96
    logic [31:0] data;
  } key_write_t;

  // cache maintenance from the register block
  typedef struct packed {
    logic       inv_line;
    logic       inv_all;
    line_addr_t line;
  } cache_inv_t;

  // header helpers
  function automatic bundle_len_t bundle_len(header_t h);
    bundle_len_t len;
    len = 4'd1;
    for (int i = 0; i < MAX_SLOTS; i++) begin
      if (i <= int'(h.slots_m1)) len = len + (h.cmask[i] ? 4'd1 : 4'd2);
    end
    return len;
  endfunction

  // length code: the compressed mask and slot count in the low bits of a header
  localparam int unsigned LEN_CODE_W = 6;
  typedef logic [LEN_CODE_W-1:0] len_code_t;

  function automatic logic [4:0] code_stop(parcel_idx_t parcel, len_code_t code);
    return 5'(parcel) + 5'(bundle_len(header_t'(code)));
  endfunction

  // beats of a two-packet window from the header's beat up to the one holding parcel stop-1
  function automatic logic [3:0] stop_beats(logic second_beat, logic [4:0] stop);
    logic [1:0] last_beat;
    last_beat = 2'((stop - 5'd1) >> 2);
    return (4'b1111 << second_beat) & (4'b1111 >> (2'd3 - last_beat));
  endfunction

  function automatic logic is_direct(ctrl_kind_e k);
    return (k == CTRL_BRANCH) || (k == CTRL_JUMP) || (k == CTRL_CALL);
  endfunction

  function automatic logic is_transfer(ctrl_kind_e k);
    return (k != CTRL_NONE) && (k != CTRL_LOOP) && (k != CTRL_RSVD);
  endfunction

  // header encodings that deliver an illegal-encoding fault
  function automatic logic header_illegal(header_t h, logic decomp_en);
    logic [3:0] present;
    logic       bad;
    present = 4'b1111 >> (2'd3 - h.slots_m1);
    bad = 1'b0;
    if (h.ctrl == CTRL_RSVD) bad = 1'b1;
    if (h.wait_kind == WAIT_RSVD) bad = 1'b1;
    if ((h.cmask & ~present) != 4'd0) bad = 1'b1;
    if (!decomp_en && (h.cmask != 4'd0)) bad = 1'b1;
    if ((h.ctrl != CTRL_NONE) && h.cmask[h.slots_m1]) bad = 1'b1;
    if ((h.ctrl != CTRL_NONE) && (h.wait_kind != WAIT_NONE)) bad = 1'b1;
    if (h.hint && !is_direct(h.ctrl)) bad = 1'b1;
    if ((h.loop_pop != 2'd0) && !is_transfer(h.ctrl)) bad = 1'b1;
    return bad;
  endfunction

endpackage
