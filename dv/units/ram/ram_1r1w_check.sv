// One-read one-write RAM wrapper checker

module ram_1r1w_check #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter int ID = 0
) (
    input logic clk,
    input int unsigned seed
);

  localparam int W_ADDR = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int RECENT = 16;

  logic wr_en;
  logic [W_ADDR-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic rd_en;
  logic [W_ADDR-1:0] rd_addr;
  wire [WIDTH-1:0] rd_data;

  logic [WIDTH-1:0] ref_mem[DEPTH];
  bit ref_valid[DEPTH];
  logic [WIDTH-1:0] expected;
  bit check_pending;
  int unsigned state;
  int unsigned recent[RECENT];
  int recent_head;
  int checked;
  int collisions;
  int errors;

  msl_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  function automatic int unsigned next_random();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32)
    word = (word << 32) | WIDTH'(next_random());
    return word;
  endfunction

  initial begin
    state = seed * 2654435761 + ID + 1;
    wr_en = 0;
    rd_en = 0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    checked = 0;
    collisions = 0;
    errors = 0;
    check_pending = 0;
    recent_head = 0;
    foreach (recent[index]) recent[index] = 0;
  end

  // Update the reference, old data on a collision
  always @(posedge clk) begin
    check_pending <= 0;
    if (wr_en) begin
      ref_mem[wr_addr] <= wr_data;
      ref_valid[wr_addr] <= 1;
      recent[recent_head] <= wr_addr;
      recent_head <= (recent_head + 1) % RECENT;
    end
    if (rd_en && ref_valid[rd_addr]) begin
      expected <= ref_mem[rd_addr];
      check_pending <= 1;
      if (wr_en && wr_addr == rd_addr) collisions++;
    end
  end

  // Compare the read data, then drive the next requests
  always @(negedge clk) begin
    if (check_pending) begin
      checked++;
      if (rd_data !== expected) begin
        errors++;
        if (errors <= 5)
          $display(
              "ERROR ram_1r1w %0d (%0dx%0d): read %h, expected %h",
              ID,
              DEPTH,
              WIDTH,
              rd_data,
              expected
          );
      end
    end
    wr_en   <= (next_random() % 5) < 3;
    rd_en   <= (next_random() % 10) < 7;
    wr_addr <= W_ADDR'(next_random() % DEPTH);
    if (next_random() % 2 == 0) rd_addr <= W_ADDR'(recent[next_random()%RECENT]);
    else rd_addr <= W_ADDR'(next_random() % DEPTH);
    wr_data <= random_word();
  end

endmodule
