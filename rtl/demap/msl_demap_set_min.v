// Masked minimum of one bit set

module msl_demap_set_min (
    clk,
    dmp_metric_s4,
    dmp_member_c4,
    dmp_min_s6
);

  parameter integer POINTS = 64;
  parameter integer W_MET = 16;

  localparam integer GROUP = 8;
  localparam integer GROUPS = POINTS / GROUP;
  localparam integer TREE = 8;
  localparam [W_MET-1:0] MET_EMPTY = {1'b0, {(W_MET - 1) {1'b1}}};

  input wire clk;
  input wire [POINTS*W_MET-1:0] dmp_metric_s4;
  input wire [POINTS-1:0] dmp_member_c4;
  output reg signed [W_MET-1:0] dmp_min_s6;

  function automatic signed [W_MET-1:0] lower;
    input signed [W_MET-1:0] first;
    input signed [W_MET-1:0] second;
    begin
      lower = (second < first) ? second : first;
    end
  endfunction

  // Three compare-select levels, which keeps the member mask off a long chain
  function automatic signed [W_MET-1:0] lowest;
    input [TREE*W_MET-1:0] values;
    reg signed [W_MET-1:0] pair0;
    reg signed [W_MET-1:0] pair1;
    reg signed [W_MET-1:0] pair2;
    reg signed [W_MET-1:0] pair3;
    begin
      pair0  = lower(values[0*W_MET+:W_MET], values[1*W_MET+:W_MET]);
      pair1  = lower(values[2*W_MET+:W_MET], values[3*W_MET+:W_MET]);
      pair2  = lower(values[4*W_MET+:W_MET], values[5*W_MET+:W_MET]);
      pair3  = lower(values[6*W_MET+:W_MET], values[7*W_MET+:W_MET]);
      lowest = lower(lower(pair0, pair1), lower(pair2, pair3));
    end
  endfunction

  reg signed [W_MET-1:0] part_next[0:GROUPS-1];
  reg signed [W_MET-1:0] part_s5[0:GROUPS-1];
  reg signed [W_MET-1:0] min_next;
  reg [TREE*W_MET-1:0] masked;
  reg [TREE*W_MET-1:0] parts;
  integer group_next;
  integer group_min;
  integer group_reg;
  integer member;

  // Replace the points outside the set by the empty metric
  always @* begin
    masked = {TREE * W_MET{1'b0}};
    for (group_next = 0; group_next < GROUPS; group_next = group_next + 1) begin
      for (member = 0; member < GROUP; member = member + 1) begin
        masked[member*W_MET+:W_MET] = dmp_member_c4[group_next*GROUP+member] ?
            dmp_metric_s4[(group_next*GROUP+member)*W_MET+:W_MET] : MET_EMPTY;
      end
      part_next[group_next] = lowest(masked);
    end
  end

  // Pad the group minimums to the tree width
  always @* begin
    parts = {TREE * W_MET{1'b0}};
    for (group_min = 0; group_min < TREE; group_min = group_min + 1) begin
      parts[group_min*W_MET+:W_MET] = (group_min < GROUPS) ? part_s5[group_min] : MET_EMPTY;
    end
    min_next = lowest(parts);
  end

  // Register the group and set minimums
  always @(posedge clk) begin
    for (group_reg = 0; group_reg < GROUPS; group_reg = group_reg + 1) begin
      part_s5[group_reg] <= part_next[group_reg];
    end
    dmp_min_s6 <= min_next;
  end

endmodule
