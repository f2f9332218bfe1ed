// Q-Channel power controller
module qchannel_ctrl (
  input  logic i_clk,
  input  logic i_rst_n,
  output logic o_qreq_n,
  input  logic i_qaccept_n,
  input  logic i_qdeny,
  input  logic i_qactive
);

  int unsigned timeout_cycles = 256;
  int unsigned last_cycles;

  // the device comes out of reset stopped
  initial o_qreq_n = 1'b0;

  // the request changes at the falling edge, like the other masters
  task automatic set_request(input logic level_n);
    @(negedge i_clk);
    o_qreq_n = level_n;
  endtask

  // returns 1 when accepted, 0 on a denial or a time-out
  task automatic request(output bit accepted);
    int unsigned waited;
    set_request(1'b0);
    waited = 0;
    accepted = 1'b0;
    forever begin
      @(posedge i_clk);
      waited++;
      if (!i_qaccept_n) begin
        accepted = 1'b1;
        break;
      end
      if (i_qdeny || waited > timeout_cycles) break;
    end
    last_cycles = waited;
  endtask

  task automatic exit(output bit done);
    int unsigned waited;
    set_request(1'b1);
    waited = 0;
    done = 1'b0;
    forever begin
      @(posedge i_clk);
      waited++;
      if (i_qaccept_n) begin
        done = 1'b1;
        break;
      end
      if (waited > timeout_cycles) break;
    end
    last_cycles = waited;
  endtask

endmodule
