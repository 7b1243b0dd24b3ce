// Formal harness for the sequencer and commit controller

module msl_seq_formal (
`include "msl_seq_ports.svh"
);

`include "msl_seq_dut.svh"

  // Timeout of the current step
  wire timed = (seq_state != 4'd0) && (seq_state != 4'd9);
  wire [2:0] step_index = seq_state[2:0] - 3'd1;
  wire [15:0] timeout = reg_step_cfg[step_index*32+16+:16];

  logic due_q = 1'b0;
  logic pre_q = 1'b0;
  always @(posedge clk) begin
    due_q <= rst_n && timed && seq_step_cycles >= timeout;
    pre_q <= seq_tag[3];
  end

  always @(posedge clk) begin
    if (rst_n && !init) begin
      // Progress: a step never lasts beyond its timeout
      if (due_q) assert (seq_step_cycles == 16'd0);
      // One commit at a time
      assert ({1'b0, seq_pending} + {1'b0, seq_staged} + {1'b0, seq_travel} <= 2'd1);
      // The commit tag only right after the pre-commit tag
      if (seq_tag[2]) assert (pre_q);
    end
  end

endmodule
