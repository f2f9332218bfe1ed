// Loop buffer rows and the replay's release gate, shared by the loop control modules
package gsi_loop_pkg;
  import gsi_pkg::*;

  localparam int unsigned LBUF_IDX_W = $clog2(LOOP_BUF_BUNDLES);
  localparam int unsigned LBUF_CNT_W = LBUF_IDX_W + 1;

  typedef logic [LBUF_IDX_W-1:0] lbuf_idx_t;
  typedef logic [LBUF_CNT_W-1:0] lbuf_cnt_t;

  // loop buffer word
  typedef struct packed {
    lbuf_entry_t entry;
    pc_t         seq_next;
    logic        static_mode;
  } lbuf_word_t;

  // wake wait after a wait bundle whose successor is replayed or follows a replay
  typedef enum logic [2:0] {
    GATE_NONE = 3'd0,
    GATE_WAKE = 3'd1,
    GATE_FTG  = 3'd2,
    GATE_REL1 = 3'd3,
    GATE_REL2 = 3'd4
  } lbuf_gate_e;

endpackage
