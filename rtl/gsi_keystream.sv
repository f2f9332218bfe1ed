// Keystream engine
//
// PRESENT-80 and PRESENT-128 in counter mode, unrolled into eight stages of four round slots with
// the key schedule and the key size beside the state, so one counter block of either size enters
// every cycle. A read is registered when it issues in cycle i, and its four counter blocks enter in
// burst order in cycles i+1 to i+4. The last stage's result for burst position k is seen in cycle
// i+8+k and kept in the read's entry after that. Killed blocks still flow to the end, so an entry
// is never rewritten while its read is open.
module gsi_keystream
  import gsi_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_key_write_valid,
    input  key_write_t                                 i_key_write,
    input  logic       [KEY_SLOTS-1:0]                 i_zeroize,
    input  logic       [KEY_SLOTS-1:0]                 i_key_size,
    output logic       [KEY_SLOTS-1:0]                 o_key_started,
    output logic       [KEY_SLOTS-1:0]                 o_key_loaded,
    output logic       [KEY_SLOTS-1:0]                 o_key_zeroized,
    input  logic                                       i_issue_valid,
    input  xread_t                                     i_issue,
    output logic       [   XREADS-1:0][LINE_BEATS-1:0] o_entry_done,
    output logic       [   XREADS-1:0][LINE_BEATS-1:0] o_entry_killed,
    output beat_t      [   XREADS-1:0][LINE_BEATS-1:0] o_entry_data
);

  localparam int unsigned KEY_WORDS = 4;
  localparam int unsigned SHORT_KEY_WORDS = 3;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned SHORT_KEY_BITS = 80;
  localparam int unsigned SHORT_KEY_LSB = KEY_BITS - SHORT_KEY_BITS;
  localparam int unsigned SHORT_TOP_BITS = SHORT_KEY_BITS - 2 * WORD_W;
  localparam int unsigned ROTATION = 61;
  localparam int unsigned ROUNDS = 31;
  localparam int unsigned BLOCK_W = 64;

  typedef logic [BLOCK_W-1:0] cipher_block_t;
  typedef logic [SHORT_KEY_BITS-1:0] short_key_t;
  typedef logic [$clog2(LINE_BEATS)-1:0] pos_t;

  // one counter block on its way through the rounds
  typedef struct packed {
    logic          valid;
    logic          killed;
    logic          slot;
    logic          size;
    xid_t          id;
    pos_t          pos;
    cipher_block_t state;
    key_t          key;
  } stage_t;

  // S-box of PRESENT: An Ultra-Lightweight Block Cipher, section 3
  function automatic logic [3:0] sbox(logic [3:0] x);
    logic [3:0] y;
    case (x)
      4'h0: y = 4'hC;
      4'h1: y = 4'h5;
      4'h2: y = 4'h6;
      4'h3: y = 4'hB;
      4'h4: y = 4'h9;
      4'h5: y = 4'h0;
      4'h6: y = 4'hA;
      4'h7: y = 4'hD;
      4'h8: y = 4'h3;
      4'h9: y = 4'hE;
      4'hA: y = 4'hF;
      4'hB: y = 4'h8;
      4'hC: y = 4'h4;
      4'hD: y = 4'h7;
      4'hE: y = 4'h1;
      default: y = 4'h2;
    endcase
    return y;
  endfunction

  // One round and the key schedule step of the block's own size, as in section 3 and the appendix
  // of the same paper. An 80-bit key is held in bits 127:48, so the round key is bits 127:64 for
  // both sizes. The two updates agree on bits 127:124 and 119:109, and the size picks every other
  // bit with one 2:1 mux. Bits 47:0 of an 80-bit key are never read and take the 128-bit update.
  function automatic stage_t round(stage_t in, logic [4:0] number);
    stage_t        out;
    cipher_block_t mixed;
    cipher_block_t substituted;
    key_t          long_key;
    short_key_t    short_key;
    out   = in;
    mixed = in.state ^ in.key[KEY_BITS-1-:BLOCK_W];
    for (int nibble = 0; nibble < BLOCK_W / 4; nibble++) begin
      substituted[4*nibble+:4] = sbox(mixed[4*nibble+:4]);
    end
    for (int bit_index = 0; bit_index < BLOCK_W - 1; bit_index++) begin
      out.state[(16*bit_index)%(BLOCK_W-1)] = substituted[bit_index];
    end
    out.state[BLOCK_W-1] = substituted[BLOCK_W-1];

    // 128-bit schedule
    long_key = {in.key[KEY_BITS-ROTATION-1:0], in.key[KEY_BITS-1:KEY_BITS-ROTATION]};
    long_key[127:124] = sbox(long_key[127:124]);
    long_key[123:120] = sbox(long_key[123:120]);
    long_key[66:62] = long_key[66:62] ^ number;

    // 80-bit schedule
    short_key = in.key[KEY_BITS-1-:SHORT_KEY_BITS];
    short_key = {
      short_key[SHORT_KEY_BITS-ROTATION-1:0], short_key[SHORT_KEY_BITS-1:SHORT_KEY_BITS-ROTATION]
    };
    short_key[79:76] = sbox(short_key[79:76]);
    short_key[19:15] = short_key[19:15] ^ number;

    out.key = in.size ? long_key : {short_key, long_key[SHORT_KEY_LSB-1:0]};
    return out;
  endfunction

  // key slots
  key_t [KEY_SLOTS-1:0]                key_r;
  key_t [KEY_SLOTS-1:0]                key_nxt;
  logic [KEY_SLOTS-1:0][KEY_WORDS-1:0] words_r;
  logic [KEY_SLOTS-1:0][KEY_WORDS-1:0] words_nxt;
  logic [KEY_SLOTS-1:0]                zeroized_r;
  logic [KEY_SLOTS-1:0]                zeroized_nxt;
  logic [KEY_SLOTS-1:0]                loaded;
  logic [KEY_SLOTS-1:0]                locked;

  // The register block fixes a slot's size before its first word, so the size is read live.
  always_comb begin
    for (int slot = 0; slot < KEY_SLOTS; slot++) begin
      loaded[slot] = (i_key_size[slot] ? (&words_r[slot]) : (&words_r[slot][SHORT_KEY_WORDS-1:0]))
          && !zeroized_r[slot];
      locked[slot] = loaded[slot] || zeroized_r[slot];
    end
  end

  // An 80-bit slot has no fourth word, so a write to it is dropped.
  always_comb begin
    key_nxt      = key_r;
    words_nxt    = words_r;
    zeroized_nxt = zeroized_r;
    if (i_key_write_valid && !locked[i_key_write.slot]) begin
      if (i_key_size[i_key_write.slot]) begin
        case (i_key_write.word)
          2'd0: key_nxt[i_key_write.slot][0+:WORD_W] = i_key_write.data;
          2'd1: key_nxt[i_key_write.slot][WORD_W+:WORD_W] = i_key_write.data;
          2'd2: key_nxt[i_key_write.slot][2*WORD_W+:WORD_W] = i_key_write.data;
          default: key_nxt[i_key_write.slot][3*WORD_W+:WORD_W] = i_key_write.data;
        endcase
      end else begin
        case (i_key_write.word)
          2'd0: key_nxt[i_key_write.slot][SHORT_KEY_LSB+:WORD_W] = i_key_write.data;
          2'd1: key_nxt[i_key_write.slot][SHORT_KEY_LSB+WORD_W+:WORD_W] = i_key_write.data;
          2'd2: begin
            key_nxt[i_key_write.slot][KEY_BITS-1-:SHORT_TOP_BITS] =
                i_key_write.data[SHORT_TOP_BITS-1:0];
          end
          default: ;
        endcase
      end
      if (i_key_size[i_key_write.slot] || (i_key_write.word != 2'd3)) begin
        words_nxt[i_key_write.slot][i_key_write.word] = 1'b1;
      end
    end
    for (int slot = 0; slot < KEY_SLOTS; slot++) begin
      if (i_zeroize[slot]) begin
        key_nxt[slot]      = '0;
        words_nxt[slot]    = '0;
        zeroized_nxt[slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_r      <= '0;
      words_r    <= '0;
      zeroized_r <= '0;
    end else begin
      key_r      <= key_nxt;
      words_r    <= words_nxt;
      zeroized_r <= zeroized_nxt;
    end
  end

  always_comb begin
    for (int slot = 0; slot < KEY_SLOTS; slot++) begin
      o_key_started[slot] = |words_r[slot];
    end
  end

  assign o_key_loaded   = loaded;
  assign o_key_zeroized = zeroized_r;

  // block sequencer
  logic issue;
  logic in_killed_at_issue;

  assign issue              = i_issue_valid && i_issue.encrypted;
  assign in_killed_at_issue = !loaded[i_issue.key_slot] || i_zeroize[i_issue.key_slot];

  logic              seq_valid_r;
  logic              seq_killed_r;
  logic              seq_slot_r;
  xid_t              seq_id_r;
  pos_t              seq_pos_r;
  line_addr_t        seq_line_r;
  beat_idx_t         seq_beat_r;
  logic       [31:0] seq_nonce_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_valid_r  <= 1'b0;
      seq_killed_r <= 1'b0;
      seq_pos_r    <= '0;
    end else if (issue) begin
      seq_valid_r  <= 1'b1;
      seq_killed_r <= in_killed_at_issue;
      seq_pos_r    <= '0;
    end else if (seq_valid_r) begin
      seq_valid_r  <= seq_pos_r != pos_t'(LINE_BEATS - 1);
      seq_killed_r <= seq_killed_r || i_zeroize[seq_slot_r];
      seq_pos_r    <= seq_pos_r + pos_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      seq_slot_r  <= i_issue.key_slot;
      seq_id_r    <= i_issue.id;
      seq_line_r  <= i_issue.line;
      seq_beat_r  <= i_issue.beat;
      seq_nonce_r <= i_issue.nonce;
    end else if (seq_valid_r) begin
      seq_beat_r <= seq_beat_r + beat_idx_t'(1);
    end
  end

  // The block's key is registered beside its slot, from the next values of both, so that the
  // rounds take it from flops and not through a select that fans out to every key bit.
  key_t seq_key_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_key_r <= '0;
    end else begin
      seq_key_r <= key_nxt[issue ? i_issue.key_slot : seq_slot_r];
    end
  end

  // pipeline input
  stage_t        in_block;
  cipher_block_t counter_block;

  assign counter_block = {seq_nonce_r, 3'b000, seq_line_r, seq_beat_r};

  always_comb begin
    in_block        = '0;
    in_block.valid  = seq_valid_r;
    in_block.killed = seq_killed_r || i_zeroize[seq_slot_r];
    in_block.slot   = seq_slot_r;
    in_block.size   = i_key_size[seq_slot_r];
    in_block.id     = seq_id_r;
    in_block.pos    = seq_pos_r;
    in_block.state  = counter_block;
    in_block.key    = seq_key_r;
  end

  // Rounds. A killed block keeps moving so that its entry is written at the usual time, but its
  // state and key bits are cleared.
  stage_t [KS_STAGES-1:0] stage_in;
  stage_t [KS_STAGES-1:0] stage_out;
  stage_t [KS_STAGES-2:0] stage_r;

  assign stage_in[0] = in_block;

  for (genvar stage = 0; stage < KS_STAGES; stage++) begin : g_stage
    if (stage > 0) begin : g_from_reg
      assign stage_in[stage] = stage_r[stage-1];
    end

    always_comb begin
      stage_t work;
      work = stage_in[stage];
      for (int slot_index = 0; slot_index < KS_ROUNDS_PER_STAGE; slot_index++) begin
        if (stage * KS_ROUNDS_PER_STAGE + slot_index < ROUNDS) begin
          work = round(work, 5'(stage * KS_ROUNDS_PER_STAGE + slot_index + 1));
        end else begin
          work.state = work.state ^ work.key[KEY_BITS-1-:BLOCK_W];
        end
      end
      // The last stage goes out before its entry is written, and a zeroize in this cycle only
      // reaches the entry, so the port sees it from the next cycle like every other entry.
      work.killed = stage_in[stage].killed
                    || ((stage < KS_STAGES - 1) && i_zeroize[stage_in[stage].slot]);
      if (work.killed) begin
        work.state = '0;
        work.key   = '0;
      end
      stage_out[stage] = work;
    end

    if (stage < KS_STAGES - 1) begin : g_reg
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          stage_r[stage].valid <= 1'b0;
        end else begin
          stage_r[stage].valid <= stage_out[stage].valid;
        end
      end

      always_ff @(posedge i_clk) begin
        stage_r[stage].killed <= stage_out[stage].killed;
        stage_r[stage].slot   <= stage_out[stage].slot;
        stage_r[stage].size   <= stage_out[stage].size;
        stage_r[stage].id     <= stage_out[stage].id;
        stage_r[stage].pos    <= stage_out[stage].pos;
        stage_r[stage].state  <= stage_out[stage].state;
        stage_r[stage].key    <= stage_out[stage].key;
      end
    end
  end

  // keystream entries
  logic   [XREADS-1:0][LINE_BEATS-1:0] done_r;
  logic   [XREADS-1:0][LINE_BEATS-1:0] done_nxt;
  logic   [XREADS-1:0][LINE_BEATS-1:0] killed_r;
  logic   [XREADS-1:0][LINE_BEATS-1:0] killed_nxt;
  beat_t  [XREADS-1:0][LINE_BEATS-1:0] data_r;
  beat_t  [XREADS-1:0][LINE_BEATS-1:0] data_nxt;
  logic   [XREADS-1:0]                 entry_slot_r;
  logic   [XREADS-1:0]                 entry_slot_nxt;
  stage_t                              last;

  assign last = stage_out[KS_STAGES-1];

  logic unused_last;
  assign unused_last = ^{last.key, last.size};

  always_comb begin
    done_nxt       = done_r;
    killed_nxt     = killed_r;
    data_nxt       = data_r;
    entry_slot_nxt = entry_slot_r;

    for (int id = 0; id < XREADS; id++) begin
      if (i_zeroize[entry_slot_r[id]]) begin
        killed_nxt[id] = '1;
        data_nxt[id]   = '0;
      end
    end

    // A read that issues under an empty slot is killed from the start, so an error beat that
    // arrives before its block leaves the engine is already marked killed.
    if (issue) begin
      done_nxt[i_issue.id]       = '0;
      killed_nxt[i_issue.id]     = {LINE_BEATS{in_killed_at_issue}};
      entry_slot_nxt[i_issue.id] = i_issue.key_slot;
    end

    if (last.valid) begin
      done_nxt[last.id][last.pos] = 1'b1;
      killed_nxt[last.id][last.pos] = killed_nxt[last.id][last.pos] || last.killed
                                      || i_zeroize[last.slot];
      data_nxt[last.id][last.pos] = (last.killed || i_zeroize[last.slot]) ? '0 : last.state;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r       <= '1;
      killed_r     <= '1;
      entry_slot_r <= '0;
    end else begin
      done_r       <= done_nxt;
      killed_r     <= killed_nxt;
      entry_slot_r <= entry_slot_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    data_r <= data_nxt;
  end

  // The last stage is seen in the cycle it computes, a cycle before its entry is written.
  always_comb begin
    for (int id = 0; id < XREADS; id++) begin
      for (int pos = 0; pos < LINE_BEATS; pos++) begin
        logic hit;
        hit = last.valid && (last.id == xid_t'(id)) && (last.pos == pos_t'(pos));
        o_entry_done[id][pos] = done_r[id][pos] || hit;
        o_entry_killed[id][pos] = killed_r[id][pos] || (hit && last.killed);
        o_entry_data[id][pos] = o_entry_killed[id][pos] ? '0 : (hit ? last.state : data_r[id][pos]);
      end
    end
  end

  // assertions
`ifndef SYNTHESIS
  a_one_block_a_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> (!seq_valid_r || (seq_pos_r == pos_t'(LINE_BEATS - 1))));
  a_issue_on_finished_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> &done_r[i_issue.id]);
  a_entry_written_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    last.valid |-> !done_r[last.id][last.pos]);
  a_no_issue_and_write_on_one_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(issue && last.valid && (i_issue.id == last.id)));
  for (genvar slot = 0; slot < KEY_SLOTS; slot++) begin : g_slot_assert
    a_locked_until_reset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (locked[slot] && i_rst_n) |=> locked[slot]);
    a_zeroized_never_loaded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) zeroized_r[slot] |-> !loaded[slot]);
  end

  for (genvar slot = 0; slot < KEY_SLOTS; slot++) begin : g_key_assert
    a_loaded_key_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (loaded[slot] && !i_zeroize[slot] && i_rst_n) |=> (key_r[slot] == $past(
        key_r[slot]
    )));
    a_zeroized_key_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      zeroized_r[slot] |-> (key_r[slot] == '0));
    a_short_key_low_bits_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_key_size[slot] |-> (key_r[slot][SHORT_KEY_LSB-1:0] == '0));
  end

  // reads issued in the last twelve cycles, entry n for n+1 cycles ago
  typedef struct packed {
    logic valid;
    xid_t id;
    logic slot;
  } issue_tag_t;

  localparam int unsigned HISTORY = KS_STAGES + LINE_BEATS;

  issue_tag_t [HISTORY-1:0] issue_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_history_r <= '0;
    end else begin
      issue_history_r <= {issue_history_r[HISTORY-2:0], {issue, i_issue.id, i_issue.key_slot}};
    end
  end

  for (genvar pos = 0; pos < LINE_BEATS; pos++) begin : g_block_assert
    a_block_of_its_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_history_r[KS_STAGES+pos-1].valid |->
      (last.valid && (last.pos == pos_t'(pos)) && (last.id == issue_history_r[KS_STAGES+pos-1].id)
       && (last.slot == issue_history_r[KS_STAGES+pos-1].slot)));
  end

  for (genvar id = 0; id < XREADS; id++) begin : g_entry_assert
    a_zeroized_entry_cleared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_zeroize[entry_slot_r[id]] && !(issue && (i_issue.id == xid_t'(id)))) |=>
      ((o_entry_killed[id] == '1) && (o_entry_data[id] == '0)));
  end

  a_killed_block_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (last.valid && last.killed) |-> (last.state == '0));

  // sizes of the blocks that entered in the last seven cycles
  typedef struct packed {
    logic valid;
    logic size;
  } size_tag_t;

  size_tag_t [KS_STAGES-2:0] size_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      size_history_r <= '0;
    end else begin
      size_history_r <= {size_history_r[KS_STAGES-3:0], {in_block.valid, in_block.size}};
    end
  end

  a_block_size_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    size_history_r[KS_STAGES-2].valid |-> (last.size == size_history_r[KS_STAGES-2].size));

  // A live block's slot is loaded, so its size can't have changed since the block entered.
  a_live_block_size_of_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (last.valid && !last.killed) |-> (last.size == i_key_size[last.slot]));

  // unkilled blocks of each slot between the stages
  logic [KEY_SLOTS-1:0] slot_in_flight;

  always_comb begin
    slot_in_flight = '0;
    for (int stage = 0; stage < KS_STAGES - 1; stage++) begin
      if (stage_r[stage].valid && !stage_r[stage].killed) begin
        slot_in_flight[stage_r[stage].slot] = 1'b1;
      end
    end
  end

  for (genvar slot = 0; slot < KEY_SLOTS; slot++) begin : g_zeroize_assert
    a_zeroize_kills_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_zeroize[slot] && i_rst_n) |=> !slot_in_flight[slot]);
  end
`endif

endmodule
