// One-port RAM wrapper checker

module ram_1p_check #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter int ID = 0
) (
    input logic clk,
    input int unsigned seed
);

  localparam int W_ADDR = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int RECENT = 16;

  logic en;
  logic we;
  logic [W_ADDR-1:0] addr;
  logic [WIDTH-1:0] wr_data;
  wire [WIDTH-1:0] rd_data;

  logic [WIDTH-1:0] ref_mem[DEPTH];
  bit ref_valid[DEPTH];
  logic [WIDTH-1:0] expected;
  bit check_pending;
  int unsigned state;
  int unsigned recent[RECENT];
  int recent_head;
  int checked;
  int errors;

  msl_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk    (clk),
      .en     (en),
      .we     (we),
      .addr   (addr),
      .wr_data(wr_data),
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
    en = 0;
    we = 0;
    addr = '0;
    wr_data = '0;
    checked = 0;
    errors = 0;
    check_pending = 0;
    recent_head = 0;
    foreach (recent[index]) recent[index] = 0;
  end

  // Update the reference on the edge the wrapper samples
  always @(posedge clk) begin
    check_pending <= 0;
    if (en && we) begin
      ref_mem[addr]   <= wr_data;
      ref_valid[addr] <= 1;
    end
    if (en && !we && ref_valid[addr]) begin
      expected <= ref_mem[addr];
      check_pending <= 1;
    end
  end

  // Compare the read data, then drive the next request
  always @(negedge clk) begin
    if (check_pending) begin
      checked++;
      if (rd_data !== expected) begin
        errors++;
        if (errors <= 5)
          $display(
              "ERROR ram_1p %0d (%0dx%0d): read %h, expected %h",
              ID,
              DEPTH,
              WIDTH,
              rd_data,
              expected
          );
      end
    end
    en <= (next_random() % 4) != 0;
    we <= next_random() % 2;
    if (next_random() % 2 == 0) addr <= W_ADDR'(recent[next_random()%RECENT]);
    else addr <= W_ADDR'(next_random() % DEPTH);
    wr_data <= random_word();
  end

  // Remember written addresses so that reads hit them
  always @(posedge clk) begin
    if (en && we) begin
      recent[recent_head] <= addr;
      recent_head <= (recent_head + 1) % RECENT;
    end
  end

endmodule
