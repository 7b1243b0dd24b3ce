// Carrier phase recovery testbench

module tb_cpr;

  // Every loop carries unroll_disable, because Verilator inlines tick() and the segment tasks at
  // each call site and unrolled loops there made a 600 MB C++ file that took over 9 GB to compile

  `include "msl_cfg.vh"
  `include "msl_defs.vh"

  import "DPI-C" function chandle msl_cpr_model_new(input int p);
  import "DPI-C" function void msl_cpr_model_step(
    input chandle h,
    input int rst_n,
    input int frq_x[],
    input int frq_y[],
    input int frq_tag,
    input int frq_ph[],
    input bit [743:0] reg_stg_cfg,
    output int cpr_x[],
    output int cpr_y[],
    output int cpr_tag,
    output int cpr_err_x[],
    output int cpr_err_y[],
    output int cpr_err_valid,
    output int cpr_evm_err_x,
    output int cpr_evm_err_y,
    output int cpr_evm_ref_x,
    output int cpr_evm_ref_y,
    output int cpr_evm_valid,
    output int cpr_phase_x,
    output int cpr_phase_y
  );

  import "DPI-C" function int msl_cpr_model_pcpe_phase(input chandle h, input int pol);
  import "DPI-C" function int msl_cpr_model_sub_phase(
    input chandle h,
    input int stage,
    input int pol,
    input int j
  );
  import "DPI-C" function void msl_cpr_model_pcpe_symbols(
    input chandle h,
    output int pcpe_x[],
    output int pcpe_y[]
  );

  import "DPI-C" function chandle tb_cpr_float_new(input int p);
  import "DPI-C" function int tb_cpr_float_step(
    input chandle h,
    input int fmt,
    input int window,
    input int valid,
    input int epoch,
    input int x[],
    input int y[],
    output real err_power,
    output real ref_power
  );

  localparam real TWO_PI = 6.283185307179586;
  localparam integer WATCHDOG = 100000;
  localparam integer MIN_GAP = (8 + SUB_BLOCKS - 1) / SUB_BLOCKS;
  localparam integer SPEC_L_CPR = 79 + 3 * (4 / SUB_BLOCKS);
  localparam integer EVM_LATENCY = SPEC_L_CPR + 8;
  localparam integer MAX_SEGMENTS = 320;
  localparam integer WINDOWS = 8;
  localparam integer RESETS = 40;
  localparam integer AHEAD = 12 / SUB_BLOCKS;
  localparam integer QAM32_L = CPR_W == 9 ? 56 : 28;
  localparam integer CORRECTION_LIMIT = 8127;
  localparam integer TABLE_STEP_LIMIT = 127;
  localparam integer HISTORY = 128;
  localparam real PH_DEGREES = 360.0 / 65536.0;

  // 32QAM at 20 dB without phase noise, where a square clamp of the lifted parts pulls the PCPE
  // phase several degrees toward the axes at 20 to 40 degrees
  localparam real BIAS_ESN0_DB = 20.0;
  localparam integer BIAS_ANGLES = 8;
  localparam real BIAS_DEGREES[BIAS_ANGLES] = '{0.0, 20.0, 30.0, 40.0, 44.0, 45.0, 46.0, 50.0};
  localparam integer BIAS_BLOCKS = 2500;
  localparam integer BIAS_SETTLE = 16;
  localparam integer BIAS_BATCH = 16;

  // The mean error may reach 4 standard errors, measured from batch means so that overlapping
  // windows are not counted as independent, plus a fixed term. The PCPE term covers the pull
  // toward the diagonals that the octagonal lift threshold max + min/2 gives, about 0.2 degree
  // at 20 dB and over 1 degree at 17 dB. The output term is the residual of the 10-iteration
  // CORDIC, atan(2^-9).
  localparam real BIAS_SIGMAS = 4.0;
  localparam real BIAS_PCPE_FIXED = 0.25;
  localparam real BIAS_OUT_FIXED = 0.112;

  // Carrier steps of 50 degrees, each of which slips the PCPE unwrap by a quadrant
  localparam real SLIP_DEGREES = 50.0;
  localparam integer SLIP_STEPS = 8;
  localparam integer SLIP_SPACING = 40;
  localparam real SLIP_NOISE = 1.0;

  // Rotation vector: sub-blocks cycle through three kinds. Kind 0 holds small points just past
  // an axis, which add nothing to the fourth-power sums but decide 45 degrees off. Kind 1 holds
  // diagonal points that set the PCPE phase of kind 0 through the A = 64 window, and kind 2
  // holds stronger points turned back by 30 degrees, so kind 1 leaves the pass windows of
  // kind 0 and its correction runs into the limit.
  localparam integer ROTATION_TRIPLETS = 3000;
  localparam real ROTATION_STEP = 0.173;
  localparam real ROTATION_ANCHOR = 200.0;
  localparam real ROTATION_FAR = 450.0;
  localparam real ROTATION_TURN_BACK = 30.0;
  // An input dropout of this many blocks leaves every pass window of its middle blocks empty
  localparam integer DROPOUT_BLOCKS = 32;
  localparam integer DROPOUT_REACH = 4;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [W_SYM_BUS-1:0] frq_x = '0;
  reg [W_SYM_BUS-1:0] frq_y = '0;
  reg [W_TAG-1:0] frq_tag = '0;
  reg [W_PH_BUS-1:0] frq_ph = '0;
  reg [W_CFG-1:0] reg_stg_cfg = '0;
  wire [W_SYM_BUS-1:0] cpr_x;
  wire [W_SYM_BUS-1:0] cpr_y;
  wire [W_TAG-1:0] cpr_tag;
  wire [W_ERR_BUS-1:0] cpr_err_x;
  wire [W_ERR_BUS-1:0] cpr_err_y;
  wire cpr_err_valid;
  wire [W_EVM-1:0] cpr_evm_err_x;
  wire [W_EVM-1:0] cpr_evm_err_y;
  wire [W_EVM-1:0] cpr_evm_ref_x;
  wire [W_EVM-1:0] cpr_evm_ref_y;
  wire cpr_evm_valid;
  wire [W_PH-1:0] cpr_phase_x;
  wire [W_PH-1:0] cpr_phase_y;

  msl_cpr dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .frq_x        (frq_x),
      .frq_y        (frq_y),
      .frq_tag      (frq_tag),
      .frq_ph       (frq_ph),
      .reg_stg_cfg  (reg_stg_cfg),
      .cpr_x        (cpr_x),
      .cpr_y        (cpr_y),
      .cpr_tag      (cpr_tag),
      .cpr_err_x    (cpr_err_x),
      .cpr_err_y    (cpr_err_y),
      .cpr_err_valid(cpr_err_valid),
      .cpr_evm_err_x(cpr_evm_err_x),
      .cpr_evm_err_y(cpr_evm_err_y),
      .cpr_evm_ref_x(cpr_evm_ref_x),
      .cpr_evm_ref_y(cpr_evm_ref_y),
      .cpr_evm_valid(cpr_evm_valid),
      .cpr_phase_x  (cpr_phase_x),
      .cpr_phase_y  (cpr_phase_y)
  );

  always #5 clk = ~clk;

  chandle model;
  int in_x[2*P];
  int in_y[2*P];
  int in_ph[G];
  int model_x[2*P];
  int model_y[2*P];
  int model_err_x[2*G];
  int model_err_y[2*G];
  int model_tag;
  int model_err_valid;
  int model_evm_err_x;
  int model_evm_err_y;
  int model_evm_ref_x;
  int model_evm_ref_y;
  int model_evm_valid;
  int model_phase_x;
  int model_phase_y;
  int model_pcpe[2];

  int errors = 0;
  int checked_blocks = 0;
  int checked_errors = 0;
  int checked_evm = 0;
  longint cycle = 0;
  int seed = 1;
  string test_name = "sweep";
  real noise = 2.0;
  real linewidth = 1.0e-4;
  real carrier[2] = '{0.0, 0.0};
  int format = 0;
  int epoch = 0;
  int on_limit = 0;
  int limit_on_l = 0;
  int limit_below = 0;
  int limit_above = 0;
  int evm_fail = 0;
  int segment_count = 0;
  int resets_done = 0;
  int valid_after_reset = 0;
  int measuring = 0;
  int check_quality = 1;
  int segment_of_cycle[WATCHDOG+1];
  real segment_err[MAX_SEGMENTS];
  real segment_ref[MAX_SEGMENTS];
  int segment_format[MAX_SEGMENTS];
  int segment_size[MAX_SEGMENTS];
  real segment_float_err[MAX_SEGMENTS];
  real segment_float_ref[MAX_SEGMENTS];
  chandle twin;
  int twin_format = 0;
  int twin_window = 1;
  int format_of_cycle[WATCHDOG+1];
  int phase_pairs = 0;
  int refined_moved = 0;
  int angle_of_cycle[WATCHDOG+1];
  int tx_re[HISTORY][2][P];
  int tx_im[HISTORY][2][P];
  real carrier_of_block[HISTORY][2];
  int slip_of_cycle[WATCHDOG+1];
  int dropout = 0;
  int dropout_of_cycle[WATCHDOG+1];
  int empty_windows = 0;
  int slip_measuring = 0;
  int slip_count = 0;
  int slip_format[8];
  int slip_size[8];
  int slip_errors[8][2];
  int slip_slips[8][2];
  int last_quadrant[2][2];
  int slip_fail = 0;
  int model_pcpe_x[2*P];
  int model_pcpe_y[2*P];
  int model_sub_phase[2][2][SUB_BLOCKS];
  int rotation_vector = 0;
  longint rotation_sub = 0;
  real rotation_theta = 10.0;
  int rotation_limit = 0;
  int rotation_hits = 0;
  int worst_step = 0;
  int bias_fail = 0;
  int bias_measuring = 0;
  real bias_sum[BIAS_ANGLES][2];
  int bias_count[BIAS_ANGLES];
  real batch_sum[BIAS_ANGLES][2][2];
  int batch_fill[BIAS_ANGLES];
  real batch_mean_sum[BIAS_ANGLES][2];
  real batch_mean_square[BIAS_ANGLES][2];
  int batch_count[BIAS_ANGLES];

  // Gaussian sample
  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  function automatic int clamp_sym(real value);
    int v;
    v = int'($floor(value + 0.5));
    if (v > 511) v = 511;
    if (v < -512) v = -512;
    return v;
  endfunction

  // Random constellation point of the active format in grid units
  task automatic grid_point(output int a, output int b);
    int top;
    case (format)
      0: top = 1;
      1: top = 3;
      2: top = 5;
      default: top = 7;
    endcase
    do begin
      a = 2 * int'($urandom_range(top, 0)) - top;
      b = 2 * int'($urandom_range(top, 0)) - top;
    end while (format == 2 && (a == 5 || a == -5) && (b == 5 || b == -5));
  endtask

  function automatic real grid_unit();
    case (format)
      0: return real'(GRID_QPSK);
      1: return real'(GRID_QAM16);
      2: return real'(GRID_QAM32);
      default: return real'(GRID_QAM64);
    endcase
  endfunction

  // Estimator magnitude of a 10-bit symbol under the 32QAM mask, as the unit specifies it
  function automatic int limit_magnitude(input int re, input int im);
    int t[2];
    int lsb;
    lsb = 1 << (CPR_W - 8);
    t[0] = re >>> (W_SYM - CPR_W);
    t[1] = im >>> (W_SYM - CPR_W);
    /*verilator unroll_disable*/
    for (int k = 0; k < 2; k++) begin
      t[k] = t[k] & ~(lsb - 1);
      if (t[k] == -(1 << (CPR_W - 1))) t[k] = t[k] + lsb;
      if (t[k] < 0) t[k] = -t[k];
    end
    return t[0] > t[1] ? t[0] + (t[1] >> 1) : t[1] + (t[0] >> 1);
  endfunction

  // One symbol whose estimator parts are (a, b) in some order and signs, with random bits
  // below the estimator word, so negative parts also reach the limit through truncation
  task automatic limit_symbol(input int a, input int b, output int re, output int im);
    int step;
    int parts[2];
    step = 1 << (W_SYM - CPR_W);
    parts[0] = $urandom_range(1, 0) ? a : -a;
    parts[1] = $urandom_range(1, 0) ? b : -b;
    if ($urandom_range(1, 0)) begin
      re = parts[0];
      im = parts[1];
    end else begin
      re = parts[1];
      im = parts[0];
    end
    re = re * step + int'($urandom_range(step - 1, 0));
    im = im * step + int'($urandom_range(step - 1, 0));
  endtask

  // Every lane on the limit, one below it or one above it. X mixes symbols on L with symbols
  // just inside, Y with symbols just outside, so that scaling the ones on L would turn the
  // principal axis in both.
  task automatic limit_block();
    int on_l[7][2];
    int below_l[3][2];
    int above_l[3][2];
    if (CPR_W == 9) begin
      on_l    = '{'{56, 0}, '{40, 32}, '{48, 16}, '{44, 24}, '{52, 8}, '{57, 0}, '{37, 38}};
      below_l = '{'{54, 2}, '{55, 0}, '{36, 36}};
      above_l = '{'{56, 2}, '{58, 0}, '{40, 34}};
    end else begin
      on_l    = '{'{28, 0}, '{20, 16}, '{22, 13}, '{21, 14}, '{24, 8}, '{26, 4}, '{18, 19}};
      below_l = '{'{27, 0}, '{20, 15}, '{22, 11}};
      above_l = '{'{29, 0}, '{28, 2}, '{21, 16}};
    end
    /*verilator unroll_disable*/
    for (int k = 0; k < P; k++) begin
      /*verilator unroll_disable*/
      for (int pol = 0; pol < 2; pol++) begin
        int pick;
        int re;
        int im;
        int mag;
        if (k % 2 == 0) begin
          pick = $urandom_range(6, 0);
          limit_symbol(on_l[pick][0], on_l[pick][1], re, im);
        end else begin
          pick = $urandom_range(2, 0);
          if (pol == 0) limit_symbol(below_l[pick][0], below_l[pick][1], re, im);
          else limit_symbol(above_l[pick][0], above_l[pick][1], re, im);
        end
        mag = limit_magnitude(re, im);
        if (mag == QAM32_L) limit_on_l++;
        else if (mag < QAM32_L) limit_below++;
        else limit_above++;
        if (pol == 0) begin
          in_x[2*k]   = re;
          in_x[2*k+1] = im;
        end else begin
          in_y[2*k]   = re;
          in_y[2*k+1] = im;
        end
      end
    end
  endtask

  function automatic int round_part(input real value);
    return int'($floor(value + 0.5));
  endfunction

  function automatic real wrap_degrees(input real value);
    return value - 360.0 * $floor((value + 180.0) / 360.0);
  endfunction

  // Small point just past the axis at 90 or 180 degrees of the theta frame, drawn until both the
  // symbol and its estimator input lie past the axis and the symbol stays within a degree of it
  task automatic axis_point(input real theta, output int re, output int im);
    int  axis;
    real angle;
    real radius;
    real input_angle;
    real part_angle;
    axis = 90 + 90 * int'($urandom_range(1, 0));
    /*verilator unroll_disable*/
    for (int attempt = 0; attempt < 50; attempt++) begin
      radius = 12.0 + 3.0 * real'($urandom_range(1000, 0)) / 1000.0;
      angle = (theta + axis + 1.5 * real'($urandom_range(1000, 0)) / 1000.0) * TWO_PI / 360.0;
      re = round_part(radius * $cos(angle));
      im = round_part(radius * $sin(angle));
      input_angle = wrap_degrees($atan2(real'(im), real'(re)) * 360.0 / TWO_PI - theta - axis);
      part_angle = wrap_degrees($atan2(real'(im >>> (W_SYM - CPR_W)), real'(re >>> (W_SYM - CPR_W)))
                                * 360.0 / TWO_PI - theta - axis);
      if (part_angle >= -0.2 && input_angle <= 1.0) break;
    end
  endtask

  // Fill every sub-block with its kind of the rotation vector
  task automatic rotation_block();
    /*verilator unroll_disable*/
    for (int j = 0; j < SUB_BLOCKS; j++) begin
      int kind;
      kind = int'(rotation_sub % 3);
      if (kind == 0) rotation_theta += ROTATION_STEP;
      /*verilator unroll_disable*/
      for (int k = 32 * j; k < 32 * j + 32; k++) begin
        /*verilator unroll_disable*/
        for (int pol = 0; pol < 2; pol++) begin
          int re;
          int im;
          if (kind == 0) begin
            axis_point(rotation_theta, re, im);
          end else begin
            real angle;
            real radius;
            radius = (kind == 1) ? ROTATION_ANCHOR : ROTATION_FAR;
            angle = rotation_theta + 45.0 + 90.0 * $urandom_range(3, 0);
            if (kind == 2) angle -= ROTATION_TURN_BACK;
            re = round_part(radius * $cos(angle * TWO_PI / 360.0));
            im = round_part(radius * $sin(angle * TWO_PI / 360.0));
          end
          if (pol == 0) begin
            in_x[2*k]   = re;
            in_x[2*k+1] = im;
          end else begin
            in_y[2*k]   = re;
            in_y[2*k+1] = im;
          end
        end
      end
      rotation_sub++;
    end
  endtask

  // Next block: grid points with Wiener phase noise and AWGN
  task automatic make_block(input bit random_data);
    /*verilator unroll_disable*/
    for (int k = 0; k < P; k++) begin
      /*verilator unroll_disable*/
      for (int pol = 0; pol < 2; pol++) begin
        int  a;
        int  b;
        real re;
        real im;
        carrier[pol] = carrier[pol] + linewidth * gauss();
        grid_point(a, b);
        tx_re[cycle%HISTORY][pol][k] = a;
        tx_im[cycle%HISTORY][pol][k] = b;
        carrier_of_block[cycle%HISTORY][pol] = carrier[pol];
        re = (a * $cos(TWO_PI * carrier[pol]) - b * $sin(TWO_PI * carrier[pol])) * grid_unit();
        im = (a * $sin(TWO_PI * carrier[pol]) + b * $cos(TWO_PI * carrier[pol])) * grid_unit();
        re = re + noise * gauss();
        im = im + noise * gauss();
        if (random_data) begin
          re = real'(int'($urandom_range(1023, 0)) - 512);
          im = real'(int'($urandom_range(1023, 0)) - 512);
        end
        if (dropout != 0) begin
          re = 0.0;
          im = 0.0;
        end
        if (pol == 0) begin
          in_x[2*k]   = clamp_sym(re);
          in_x[2*k+1] = clamp_sym(im);
        end else begin
          in_y[2*k]   = clamp_sym(re);
          in_y[2*k+1] = clamp_sym(im);
        end
      end
    end

    // Symbols on and just inside the 32QAM limit in both estimator widths, outside the EVM lanes
    if (on_limit != 0) begin
      in_x[42] = 112;
      in_x[43] = 0;
      in_x[44] = 0;
      in_x[45] = -112;
      in_x[46] = 110;
      in_x[47] = 0;
      in_y[48] = 80;
      in_y[49] = 64;
      in_y[50] = -512;
      in_y[51] = -512;
    end

    if (on_limit == 2) limit_block();
    if (rotation_vector != 0) rotation_block();

    /*verilator unroll_disable*/
    for (int k = 0; k < 2 * P; k++) begin
      frq_x[k*W_SYM+:W_SYM] = in_x[k][W_SYM-1:0];
      frq_y[k*W_SYM+:W_SYM] = in_y[k][W_SYM-1:0];
    end
    /*verilator unroll_disable*/
    for (int k = 0; k < G; k++) begin
      in_ph[k] = int'($urandom_range(65535, 0));
      frq_ph[k*W_PH+:W_PH] = in_ph[k][W_PH-1:0];
    end
  endtask

  function automatic int field(input logic [W_SYM_BUS-1:0] bus, input int index);
    return int'($signed(bus[index*W_SYM+:W_SYM]));
  endfunction

  function automatic int err_field(input logic [W_ERR_BUS-1:0] bus, input int index);
    return int'($signed(bus[index*W_ERR+:W_ERR]));
  endfunction

  task automatic report(input string what, input int seen, input int expected);
    errors++;
    if (errors <= 12) $display("cycle %0d: %s = %0d, model %0d", cycle, what, seen, expected);
  endtask

  // Compare every output with the model
  task automatic compare();
    if (cycle == 0) return;
    if (cpr_tag != model_tag[W_TAG-1:0]) report("cpr_tag", int'(cpr_tag), model_tag);
    if (cpr_err_valid != model_err_valid[0])
      report("cpr_err_valid", cpr_err_valid, model_err_valid);
    if (cpr_evm_valid != model_evm_valid[0])
      report("cpr_evm_valid", cpr_evm_valid, model_evm_valid);
    if (cpr_tag[TAG_VALID]) begin
      checked_blocks++;
      if (int'(cpr_phase_x) != (model_phase_x & 16'hffff))
        report("cpr_phase_x", cpr_phase_x, model_phase_x);
      if (int'(cpr_phase_y) != (model_phase_y & 16'hffff))
        report("cpr_phase_y", cpr_phase_y, model_phase_y);
      phase_check();
      sub_block_steps();
      /*verilator unroll_disable*/
      for (int k = 0; k < 2 * P; k++) begin
        if (field(cpr_x, k) != model_x[k])
          report($sformatf("cpr_x[%0d]", k), field(cpr_x, k), model_x[k]);
        if (field(cpr_y, k) != model_y[k])
          report($sformatf("cpr_y[%0d]", k), field(cpr_y, k), model_y[k]);
      end
    end
    if (cpr_err_valid) begin
      checked_errors++;
      /*verilator unroll_disable*/
      for (int k = 0; k < 2 * G; k++) begin
        if (err_field(cpr_err_x, k) != model_err_x[k])
          report($sformatf("cpr_err_x[%0d]", k), err_field(cpr_err_x, k), model_err_x[k]);
        if (err_field(cpr_err_y, k) != model_err_y[k])
          report($sformatf("cpr_err_y[%0d]", k), err_field(cpr_err_y, k), model_err_y[k]);
      end
    end
    if (cpr_evm_valid) begin
      checked_evm++;
      if (cpr_evm_err_x != model_evm_err_x) report("cpr_evm_err_x", cpr_evm_err_x, model_evm_err_x);
      if (cpr_evm_err_y != model_evm_err_y) report("cpr_evm_err_y", cpr_evm_err_y, model_evm_err_y);
      if (cpr_evm_ref_x != model_evm_ref_x) report("cpr_evm_ref_x", cpr_evm_ref_x, model_evm_ref_x);
      if (cpr_evm_ref_y != model_evm_ref_y) report("cpr_evm_ref_y", cpr_evm_ref_y, model_evm_ref_y);
      // Credit the EVM to the segment its block came from
      if (cycle >= EVM_LATENCY && segment_of_cycle[cycle-EVM_LATENCY] > 0) begin
        int id;
        id = segment_of_cycle[cycle-EVM_LATENCY] - 1;
        segment_err[id] += real'(cpr_evm_err_x) + real'(cpr_evm_err_y);
        segment_ref[id] += real'(cpr_evm_ref_x) + real'(cpr_evm_ref_y);
      end
    end
  endtask

  // Signed 16-bit difference of two phases
  function automatic int phase_diff(input int a, input int b);
    int d;
    d = (a - b) & 16'hffff;
    return d >= 32768 ? d - 65536 : d;
  endfunction

  // Output phase against the PCPE phase of the model, which the port no longer shows
  task automatic phase_check();
    int seen[2];
    int block_format;
    seen[0] = int'(cpr_phase_x);
    seen[1] = int'(cpr_phase_y);
    if (cycle < SPEC_L_CPR) return;
    block_format = format_of_cycle[cycle-SPEC_L_CPR];
    /*verilator unroll_disable*/
    for (int pol = 0; pol < 2; pol++) begin
      int step;
      int table_step;
      step = phase_diff(seen[pol], model_pcpe[pol]);
      phase_pairs++;
      if (step > CORRECTION_LIMIT || step < -CORRECTION_LIMIT)
        report($sformatf("pol %0d output phase %0d off the PCPE phase", pol, seen[pol]), step,
               model_pcpe[pol]);

      // Applied rotation in sine table steps, which must stay below an eighth of a turn
      table_step = ((seen[pol] >> 6) - (model_pcpe[pol] >> 6)) & 1023;
      if (table_step >= 512) table_step -= 1024;
      if (table_step < 0) table_step = -table_step;
      if (table_step > worst_step) worst_step = table_step;
      if (table_step > TABLE_STEP_LIMIT)
        report($sformatf("pol %0d rotation from the PCPE rotation in table steps", pol), table_step,
               TABLE_STEP_LIMIT);
      if (step == CORRECTION_LIMIT) rotation_limit++;
      if (step == CORRECTION_LIMIT && (model_pcpe[pol] & 63) == 63) rotation_hits++;
      if (block_format < 2 && step != 0)
        report($sformatf("pol %0d refined phase in format %0d", pol, block_format), seen[pol],
               model_pcpe[pol]);
      if (block_format >= 2 && step != 0) refined_moved++;

      // A pass whose window sums are both zero must leave the PCPE phase as it is
      if (block_format >= 2 && dropped_window(cycle - SPEC_L_CPR)) begin
        empty_windows++;
        if (step != 0)
          report($sformatf("pol %0d output phase moved with an empty window", pol), step, 0);
      end
    end
    if (angle_of_cycle[cycle-SPEC_L_CPR] > 0) bias_sample(angle_of_cycle[cycle-SPEC_L_CPR] - 1, seen);
  endtask

  // Check that every block within reach of a window centre was dropped
  function automatic bit dropped_window(input longint centre);
    if (centre < DROPOUT_REACH || centre + DROPOUT_REACH > cycle) return 1'b0;
    for (longint at = centre - DROPOUT_REACH; at <= centre + DROPOUT_REACH; at++) begin
      if (dropout_of_cycle[at] == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Model second pass phase of every sub-block against its PCPE phase, in sine table steps
  task automatic sub_block_steps();
    /*verilator unroll_disable*/
    for (int pol = 0; pol < 2; pol++) begin
      /*verilator unroll_disable*/
      for (int j = 0; j < SUB_BLOCKS; j++) begin
        int table_step;
        table_step = ((model_sub_phase[1][pol][j] >> 6) - (model_sub_phase[0][pol][j] >> 6)) & 1023;
        if (table_step >= 512) table_step -= 1024;
        if (table_step > TABLE_STEP_LIMIT || table_step < -TABLE_STEP_LIMIT)
          report($sformatf("pol %0d sub-block %0d model rotation in table steps", pol, j),
                 table_step, TABLE_STEP_LIMIT);
      end
    end
  endtask

  // Decision coordinate of one part, as the unit specifies it
  function automatic int decide_part(input int value, input int grid, input int top);
    int n;
    n = 2 * int'($floor(real'(value) / real'(2 * grid))) + 1;
    if (n > top) n = top;
    if (n < -top) n = -top;
    return n;
  endfunction

  // Decision errors of a derotated block against the sent points turned by its own quadrant
  function automatic int block_errors(input int symbols[2*P], input int pol, input int j,
                                      input int source, input int quadrant, input int block_format);
    int grid;
    int top;
    int count;
    grid = block_format == 2 ? GRID_QAM32 : GRID_QAM64;
    top = block_format == 2 ? 5 : 7;
    count = 0;
    /*verilator unroll_disable*/
    for (int k = 32 * j; k < 32 * j + 32; k++) begin
      int want_re;
      int want_im;
      int n_re;
      int n_im;
      int hold;
      want_re = tx_re[source%HISTORY][pol][k];
      want_im = tx_im[source%HISTORY][pol][k];
      /*verilator unroll_disable*/
      for (int q = 0; q < quadrant; q++) begin
        hold = want_re;
        want_re = -want_im;
        want_im = hold;
      end
      n_re = decide_part(symbols[2*k], grid, top);
      n_im = decide_part(symbols[2*k+1], grid, top);
      if (block_format == 2 && (n_re == 5 || n_re == -5) && (n_im == 5 || n_im == -5)) begin
        if ((symbols[2*k] < 0 ? -symbols[2*k] : symbols[2*k])
            >= (symbols[2*k+1] < 0 ? -symbols[2*k+1] : symbols[2*k+1]))
          n_im = n_im > 0 ? 3 : -3;
        else n_re = n_re > 0 ? 3 : -3;
      end
      if (n_re != want_re || n_im != want_im) count++;
    end
    return count;
  endfunction

  // Decision errors of y0 (stream 0) and the output (stream 1), each against the quadrant its
  // own phase puts every sub-block in, so a slip adds one count and not a run of errors
  task automatic slip_sample();
    int id;
    int source;
    if (cycle < SPEC_L_CPR || slip_of_cycle[cycle-SPEC_L_CPR] == 0) return;
    id = slip_of_cycle[cycle-SPEC_L_CPR] - 1;
    source = int'(cycle) - SPEC_L_CPR;
    /*verilator unroll_disable*/
    for (int pol = 0; pol < 2; pol++) begin
      /*verilator unroll_disable*/
      for (int j = 0; j < SUB_BLOCKS; j++) begin
        /*verilator unroll_disable*/
        for (int stream = 0; stream < 2; stream++) begin
          int  quadrant;
          real offset;
          offset = carrier_of_block[source%HISTORY][pol] * 65536.0 - real'(model_sub_phase[stream][pol][j]);
          quadrant = int'($floor(offset / 16384.0 + 0.5)) & 3;
          if (last_quadrant[stream][pol] >= 0 && quadrant != last_quadrant[stream][pol])
            slip_slips[id][stream]++;
          last_quadrant[stream][pol] = quadrant;
          if (stream == 0 && pol == 0)
            slip_errors[id][0] += block_errors(model_pcpe_x, pol, j, source, quadrant, slip_format[id]);
          else if (stream == 0)
            slip_errors[id][0] += block_errors(model_pcpe_y, pol, j, source, quadrant, slip_format[id]);
          else if (pol == 0)
            slip_errors[id][1] += block_errors(model_x, pol, j, source, quadrant, slip_format[id]);
          else
            slip_errors[id][1] += block_errors(model_y, pol, j, source, quadrant, slip_format[id]);
        end
      end
    end
  endtask

  // Phase error against the applied angle modulo a quarter turn, in degrees
  function automatic real quarter_error(input int phase, input real degrees);
    real units;
    units = real'(phase) - degrees / PH_DEGREES;
    units = units - 16384.0 * $floor((units + 8192.0) / 16384.0);
    return units * PH_DEGREES;
  endfunction

  // Collect the PCPE (0) and output (1) errors of sub-block 0 with their batch means
  task automatic bias_sample(input int id, input int seen[2]);
    /*verilator unroll_disable*/
    for (int pol = 0; pol < 2; pol++) begin
      real error[2];
      error[0] = quarter_error(model_pcpe[pol], BIAS_DEGREES[id]);
      error[1] = quarter_error(seen[pol], BIAS_DEGREES[id]);
      /*verilator unroll_disable*/
      for (int kind = 0; kind < 2; kind++) begin
        bias_sum[id][kind] += error[kind];
        batch_sum[id][pol][kind] += error[kind];
      end
    end
    bias_count[id]++;
    batch_fill[id]++;
    if (batch_fill[id] == BIAS_BATCH) begin
      /*verilator unroll_disable*/
      for (int pol = 0; pol < 2; pol++) begin
        /*verilator unroll_disable*/
        for (int kind = 0; kind < 2; kind++) begin
          real mean;
          mean = batch_sum[id][pol][kind] / BIAS_BATCH;
          batch_mean_sum[id][kind] += mean;
          batch_mean_square[id][kind] += mean * mean;
          batch_sum[id][pol][kind] = 0.0;
        end
      end
      batch_count[id] += 2;
      batch_fill[id] = 0;
    end
  endtask

  // Mean phase error per angle against its derived bound
  task automatic judge_bias();
    string kind_name[2] = '{"PCPE", "output"};
    real fixed[2];
    fixed[0] = BIAS_PCPE_FIXED;
    fixed[1] = BIAS_OUT_FIXED;
    /*verilator unroll_disable*/
    for (int id = 0; id < BIAS_ANGLES; id++) begin
      /*verilator unroll_disable*/
      for (int kind = 0; kind < 2; kind++) begin
        real mean;
        real batch_mean;
        real spread;
        real bound;
        if (bias_count[id] == 0 || batch_count[id] < 20) begin
          bias_fail++;
          $display("angle %0.1f: too few blocks measured", BIAS_DEGREES[id]);
          break;
        end
        mean = bias_sum[id][kind] / (2.0 * bias_count[id]);
        batch_mean = batch_mean_sum[id][kind] / batch_count[id];
        spread = batch_mean_square[id][kind] / batch_count[id] - batch_mean * batch_mean;
        if (spread < 0.0) spread = 0.0;
        bound = BIAS_SIGMAS * $sqrt(spread / (batch_count[id] - 1)) + fixed[kind];
        $display("angle %0.1f degrees, %s phase: mean error %0.3f degrees over %0d blocks, bound %0.3f",
                 BIAS_DEGREES[id], kind_name[kind], mean, bias_count[id], bound);
        if (mean > bound || mean < -bound) begin
          bias_fail++;
          $display("angle %0.1f degrees: %s phase biased", BIAS_DEGREES[id], kind_name[kind]);
        end
      end
    end
  endtask

  // Floating-point twin on the same blocks, for comparison with the measured EVM
  task automatic float_twin();
    int  ready;
    real err_power;
    real ref_power;
    if (!rst_n) begin
      twin_format = 0;
      twin_window = 1;
    end else if (frq_tag[TAG_COMMIT]) begin
      twin_format = int'(reg_stg_cfg[CFG_FMT_LSB+:2]);
      twin_window = int'(reg_stg_cfg[CFG_CPR_A_LSB+:W_CPR_A]) + 1;
    end
    ready = tb_cpr_float_step(
        twin,
        twin_format,
        twin_window,
        int'(rst_n && frq_tag[TAG_VALID]),
        int'(frq_tag[TAG_EPOCH]),
        in_x,
        in_y,
        err_power,
        ref_power
    );
    if (ready != 0 && cycle >= AHEAD && segment_of_cycle[cycle-AHEAD] > 0) begin
      int id;
      id = segment_of_cycle[cycle-AHEAD] - 1;
      segment_float_err[id] += err_power;
      segment_float_ref[id] += ref_power;
    end
  endtask

  task automatic tick(input bit random_data);
    segment_of_cycle[cycle] = measuring;
    angle_of_cycle[cycle] = bias_measuring;
    slip_of_cycle[cycle] = slip_measuring;
    dropout_of_cycle[cycle] = dropout;
    make_block(random_data);

    // Read the PCPE phases of the current output before the step moves the model on
    model_pcpe[0] = msl_cpr_model_pcpe_phase(model, 0);
    model_pcpe[1] = msl_cpr_model_pcpe_phase(model, 1);
    msl_cpr_model_pcpe_symbols(model, model_pcpe_x, model_pcpe_y);
    /*verilator unroll_disable*/
    for (int pol = 0; pol < 2; pol++) begin
      /*verilator unroll_disable*/
      for (int j = 0; j < SUB_BLOCKS; j++) begin
        model_sub_phase[0][pol][j] = msl_cpr_model_sub_phase(model, 0, pol, j);
        model_sub_phase[1][pol][j] = msl_cpr_model_sub_phase(model, 2, pol, j);
      end
    end
    msl_cpr_model_step(model, int'(rst_n), in_x, in_y, int'(frq_tag), in_ph, reg_stg_cfg, model_x,
                       model_y, model_tag, model_err_x, model_err_y, model_err_valid,
                       model_evm_err_x, model_evm_err_y, model_evm_ref_x, model_evm_ref_y,
                       model_evm_valid, model_phase_x, model_phase_y);
    float_twin();
    format_of_cycle[cycle] = twin_format;
    // Let an asynchronous reset settle before sampling
    #1;
    compare();
    slip_sample();
    @(posedge clk);
    #1;
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog");
      $fatal(1);
    end
  endtask

  // Stage a new format and window, and mark the next block as the commit
  task automatic commit(input int new_format, input int new_size);
    reg_stg_cfg[CFG_FMT_LSB+:2] = new_format[1:0];
    reg_stg_cfg[CFG_CPR_A_LSB+:W_CPR_A] = new_size[W_CPR_A-1:0];
    epoch = 1 - epoch;
    frq_tag[TAG_COMMIT] = 1'b1;
    frq_tag[TAG_EPOCH] = epoch[0];
    format = new_format;
  endtask

  // Run one segment, measuring the phase recovery over its second half
  task automatic segment(input int new_format, input int new_size, input int blocks);
    commit(new_format, new_size);
    segment_format[segment_count] = new_format;
    segment_size[segment_count] = new_size;
    segment_err[segment_count] = 0.0;
    segment_ref[segment_count] = 0.0;
    segment_float_err[segment_count] = 0.0;
    segment_float_ref[segment_count] = 0.0;
    segment_count++;
    /*verilator unroll_disable*/
    for (int b = 0; b < blocks; b++) begin
      measuring = (b >= blocks / 2) ? segment_count : 0;
      tick(0);
      frq_tag[TAG_COMMIT] = 1'b0;
    end
    measuring = 0;
  endtask

  // Error to reference power per segment, from the unit's own EVM outputs
  task automatic judge_segments();
    /*verilator unroll_disable*/
    for (int id = 0; id < segment_count; id++) begin
      real ratio;
      ratio = segment_err[id] / (segment_ref[id] + 1.0);
      $display("format %0d, A = %0d: error to reference power %f, floating-point twin %f",
               segment_format[id], 32 * (segment_size[id] + 1), ratio,
               segment_float_err[id] / (segment_float_ref[id] + 1.0));
      if (segment_ref[id] == 0.0 || ratio > 0.02) begin
        evm_fail++;
        $display("format %0d, A = %0d: phase not recovered", segment_format[id],
                 32 * (segment_size[id] + 1));
      end
    end
  endtask

  // Output against y0 per setting, each slip counted once
  task automatic judge_slips();
    /*verilator unroll_disable*/
    for (int id = 0; id < slip_count; id++) begin
      int total[2];
      /*verilator unroll_disable*/
      for (int stream = 0; stream < 2; stream++)
        total[stream] = slip_errors[id][stream] + slip_slips[id][stream];
      $display("format %0d, A = %0d: y0 %0d decision errors and %0d slips, output %0d and %0d",
               slip_format[id], 32 * (slip_size[id] + 1), slip_errors[id][0], slip_slips[id][0],
               slip_errors[id][1], slip_slips[id][1]);
      if (slip_slips[id][0] == 0) begin
        slip_fail++;
        $display("format %0d, A = %0d: the carrier steps never slipped the PCPE unwrap",
                 slip_format[id], 32 * (slip_size[id] + 1));
      end
      if (total[1] > total[0]) begin
        slip_fail++;
        $display("format %0d, A = %0d: more output errors than y0", slip_format[id],
                 32 * (slip_size[id] + 1));
      end
    end
  endtask

  int top_format;
  int window_order[$];
  bit pair_done[WINDOWS][WINDOWS];
  int pairs_done;
  int old_window;

  // Window codes whose neighbours run through every ordered pair once, largest code first
  task automatic window_walk();
    bit taken[WINDOWS][WINDOWS];
    int last;
    int next;
    taken = '{default: 1'b0};
    window_order = '{0};
    last = 0;
    /*verilator unroll_disable*/
    for (int step = 0; step < WINDOWS * WINDOWS; step++) begin
      next = -1;
      /*verilator unroll_disable*/
      for (int code = WINDOWS - 1; code >= 0 && next < 0; code--) begin
        if (!taken[last][code]) next = code;
      end
      if (next < 0) break;
      taken[last][next] = 1'b1;
      window_order.push_back(next);
      last = next;
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("noise=%f", noise));
    void'($value$plusargs("linewidth=%f", linewidth));
    process::self().srandom(seed);
    model = msl_cpr_model_new(P);
    twin = tb_cpr_float_new(P);
    top_format = FMT_SUPPORT[3] ? 3 : 2;
    $display("tb_cpr: P = %0d, CPR_W = %0d, test %s, seed %0d", P, CPR_W, test_name, seed);
    carrier[0] = real'($urandom_range(999, 0)) / 1000.0;
    carrier[1] = real'($urandom_range(999, 0)) / 1000.0;

    // Reset
    rst_n = 1'b0;
    repeat (4) tick(1);
    rst_n = 1'b1;
    repeat (3) tick(1);
    frq_tag = '0;
    frq_tag[TAG_VALID] = 1'b1;

    if (test_name == "sweep") begin
      // Every format with every window
      /*verilator unroll_disable*/
      for (int f = 0; f <= top_format; f++) begin
        /*verilator unroll_disable*/
        for (int a = 0; a < 8; a++) segment(f, a, 3 * MIN_GAP + 40 / SUB_BLOCKS);
        $display("format %0d done, %0d mismatches so far", f, errors);
      end
    end else if (test_name == "limit") begin
      // 32QAM symbols exactly on L and next to it
      on_limit = 1;
      /*verilator unroll_disable*/
      for (int a = 0; a < 8; a += 3) segment(2, a, 2 * MIN_GAP + 8);
      on_limit = 0;
      check_quality = 0;
    end else if (test_name == "limit_exact") begin
      // Whole blocks of 32QAM symbols on L and one step to either side of it, in three windows
      on_limit = 2;
      /*verilator unroll_disable*/
      for (int a = 0; a < 8; a += 3) segment(2, a, 2 * MIN_GAP + 8);
      on_limit = 0;
      check_quality = 0;
      $display("estimator magnitudes: %0d on L = %0d, %0d below, %0d above", limit_on_l, QAM32_L,
               limit_below, limit_above);
      if (limit_on_l == 0 || limit_below == 0 || limit_above == 0) begin
        errors++;
        $display("limit blocks miss a class of magnitude");
      end
    end else if (test_name == "refine") begin
      // Every window of the refined formats, entered from an unrefined format at the commit,
      // changed again while the pass windows hold sub-blocks of the old window, and switched to
      // the other refined format
      /*verilator unroll_disable*/
      for (int a = 0; a < WINDOWS; a++) begin
        /*verilator unroll_disable*/
        for (int f = 2; f <= top_format; f++) begin
          segment(a % 2, (a + 3) % WINDOWS, MIN_GAP);
          segment(f, a, 2 * MIN_GAP + int'($urandom_range(MIN_GAP, 0)));
          segment(f, (a + 5) % WINDOWS, MIN_GAP);
          segment(top_format + 2 - f, a, MIN_GAP + int'($urandom_range(MIN_GAP, 0)));
        end
        $display("window code %0d done, %0d mismatches so far", a, errors);
      end
      check_quality = 0;
    end else if (test_name == "dropout") begin
      // Input dropouts in the refined formats at the smallest and largest window, each followed
      // by the signal again
      check_quality = 0;
      /*verilator unroll_disable*/
      for (int f = 2; f <= top_format; f++) begin
        /*verilator unroll_disable*/
        for (int a = 0; a < WINDOWS; a += WINDOWS - 1) begin
          segment(f, a, 2 * MIN_GAP);
          dropout = 1;
          repeat (DROPOUT_BLOCKS) tick(0);
          dropout = 0;
          repeat (2 * MIN_GAP) tick(0);
          $display("format %0d, A = %0d dropout done, %0d mismatches so far", f, 32 * (a + 1), errors);
        end
      end
      repeat (SPEC_L_CPR) tick(0);
      $display("%0d output phases checked with empty pass windows", empty_windows);
      if (empty_windows == 0) begin
        errors++;
        $display("no pass window was empty");
      end
    end else if (test_name == "bias") begin
      // 32QAM turned by fixed angles at a low Es/N0, so a clamp of the lifted inner ring would
      // bias the PCPE phase toward the axes
      check_quality = 0;
      linewidth = 0.0;
      noise = $sqrt(20.0 * GRID_QAM32 * GRID_QAM32 / (2.0 * (10.0 ** (BIAS_ESN0_DB / 10.0))));
      $display("32QAM at Es/N0 %0.1f dB, noise %0.2f LSB per part", BIAS_ESN0_DB, noise);
      /*verilator unroll_disable*/
      for (int id = 0; id < BIAS_ANGLES; id++) begin
        carrier[0] = BIAS_DEGREES[id] / 360.0;
        carrier[1] = BIAS_DEGREES[id] / 360.0;
        commit(2, 2);
        /*verilator unroll_disable*/
        for (int b = 0; b < BIAS_BLOCKS; b++) begin
          bias_measuring = (b >= BIAS_SETTLE) ? id + 1 : 0;
          tick(0);
          frq_tag[TAG_COMMIT] = 1'b0;
        end
        bias_measuring = 0;
        $display("angle %0.1f degrees done, %0d mismatches so far", BIAS_DEGREES[id], errors);
      end
    end else if (test_name == "slip") begin
      // Rotation vector at the correction limit, then windows across PCPE unwrap slips
      check_quality = 0;
      rotation_vector = 1;
      commit(2, 1);
      /*verilator unroll_disable*/
      for (int b = 0; b < 3 * ROTATION_TRIPLETS / SUB_BLOCKS; b++) begin
        tick(0);
        frq_tag[TAG_COMMIT] = 1'b0;
        if (b % 1000 == 999) $display("rotation block %0d, %0d mismatches so far", b + 1, errors);
      end
      rotation_vector = 0;
      repeat (SPEC_L_CPR) tick(0);
      $display("rotation vector: %0d corrections at the limit, %0d with the PCPE phase at 63 mod 64",
               rotation_limit, rotation_hits);
      if (rotation_hits == 0) begin
        errors++;
        $display("rotation vector never reached the limit with the PCPE phase at 63 mod 64");
      end

      linewidth = 0.0;
      noise = SLIP_NOISE;
      /*verilator unroll_disable*/
      for (int f = 2; f <= top_format; f++) begin
        /*verilator unroll_disable*/
        for (int a = 2; a < WINDOWS; a += 5) begin
          commit(f, a);
          slip_format[slip_count] = f;
          slip_size[slip_count] = a;
          slip_errors[slip_count] = '{0, 0};
          slip_slips[slip_count] = '{0, 0};
          last_quadrant = '{'{-1, -1}, '{-1, -1}};
          slip_count++;
          /*verilator unroll_disable*/
          for (int b = 0; b < (SLIP_STEPS + 1) * SLIP_SPACING / SUB_BLOCKS; b++) begin
            if (b % (SLIP_SPACING / SUB_BLOCKS) == 0 && b != 0) begin
              carrier[0] += SLIP_DEGREES / 360.0;
              carrier[1] += SLIP_DEGREES / 360.0;
            end
            slip_measuring = (b >= 16 / SUB_BLOCKS) ? slip_count : 0;
            tick(0);
            frq_tag[TAG_COMMIT] = 1'b0;
          end
          slip_measuring = 0;
          repeat (SPEC_L_CPR) tick(0);
          $display("format %0d, A = %0d done, %0d mismatches so far", f, 32 * (a + 1), errors);
        end
      end
    end else if (test_name == "pairs") begin
      // Every ordered pair of old and new window, changed while the sums still hold old sub-blocks
      window_walk();
      pair_done = '{default: 1'b0};
      /*verilator unroll_disable*/
      for (int f = 0; f <= top_format; f++) begin
        segment(f, window_order[0], 4 * MIN_GAP);
        old_window = window_order[0];
        /*verilator unroll_disable*/
        for (int k = 1; k < window_order.size(); k++) begin
          segment(f, window_order[k], MIN_GAP + int'($urandom_range(MIN_GAP, 0)));
          pair_done[old_window][window_order[k]] = 1'b1;
          old_window = window_order[k];
        end
        $display("format %0d: %0d window changes done, %0d mismatches so far", f,
                 window_order.size() - 1, errors);
      end
      pairs_done = 0;
      foreach (pair_done[a, b]) pairs_done += pair_done[a][b];
      $display("%0d of %0d ordered window pairs changed", pairs_done, WINDOWS * WINDOWS);
      if (pairs_done != WINDOWS * WINDOWS) begin
        errors++;
        $display("window pairs missing");
      end
    end else if (test_name == "window") begin
      // Window changes at the minimum spacing while sums are mid-window
      segment(1, 7, 4 * MIN_GAP);
      /*verilator unroll_disable*/
      for (int r = 0; r < 6; r++) begin
        commit(1, (r % 2 == 0) ? 0 : 7);
        /*verilator unroll_disable*/
        for (int b = 0; b < MIN_GAP; b++) begin
          tick(0);
          frq_tag[TAG_COMMIT] = 1'b0;
        end
        $display("window change %0d done, %0d mismatches so far", r, errors);
      end
      segment(top_format, 2, 4 * MIN_GAP);
    end else if (test_name == "reset") begin
      // Core resets of random length in mid-traffic, each released into a different first cycle
      check_quality = 0;
      /*verilator unroll_disable*/
      for (int r = 0; r < RESETS; r++) begin
        int run_blocks;
        int hold;
        int lead;
        run_blocks = MIN_GAP + int'($urandom_range(4 * MIN_GAP, 0));
        commit($urandom_range(top_format, 0), $urandom_range(7, 0));
        /*verilator unroll_disable*/
        for (int b = 0; b < run_blocks; b++) begin
          frq_tag[TAG_VALID] = ($urandom_range(7, 0) != 0);
          frq_tag[TAG_BIDX_LSB+:W_BIDX] = b[W_BIDX-1:0];
          tick($urandom_range(7, 0) == 0);
          frq_tag[TAG_COMMIT] = 1'b0;
        end

        // Hold the reset while blocks keep arriving, valid or not
        hold = $urandom_range(6, 1);
        $display("reset %0d in mid-traffic for %0d cycles, %0d mismatches so far", r, hold, errors);
        rst_n = 1'b0;
        /*verilator unroll_disable*/
        for (int b = 0; b < hold; b++) begin
          frq_tag[TAG_VALID]  = $urandom_range(1, 0);
          frq_tag[TAG_COMMIT] = $urandom_range(1, 0);
          tick($urandom_range(1, 0) == 0);
        end
        rst_n = 1'b1;
        resets_done++;
        epoch = 0;

        // Start the next stretch at a new carrier phase, so the unwrap leaves its reset state
        carrier[0] = real'($urandom_range(999, 0)) / 1000.0;
        carrier[1] = real'($urandom_range(999, 0)) / 1000.0;
        frq_tag = '0;
        case (r % 4)
          0: frq_tag[TAG_VALID] = 1'b1;
          1: begin
            frq_tag[TAG_VALID] = 1'b1;
            commit($urandom_range(top_format, 0), $urandom_range(7, 0));
          end
          2: commit($urandom_range(top_format, 0), $urandom_range(7, 0));
          default: ;
        endcase
        lead = (r % 4 == 3) ? int'($urandom_range(4 * MIN_GAP, 1)) : 0;
        valid_after_reset = checked_blocks;
        /*verilator unroll_disable*/
        for (int b = 0; b < lead + EVM_LATENCY + MIN_GAP; b++) begin
          tick(b < lead && $urandom_range(1, 0) == 0);
          frq_tag[TAG_COMMIT] = 1'b0;
          frq_tag[TAG_VALID]  = (b + 1 >= lead);
        end
        if (checked_blocks == valid_after_reset) begin
          errors++;
          $display("reset %0d: no valid block compared after the release", r);
        end
      end
      $display("%0d resets done", resets_done);
    end else begin
      // Random data, validity and commits
      /*verilator unroll_disable*/
      for (int b = 0; b < 3000; b++) begin
        frq_tag[TAG_COMMIT] = 1'b0;
        frq_tag[TAG_VALID] = ($urandom_range(15, 0) != 0);
        frq_tag[TAG_ALIGNED] = $urandom_range(1, 0);
        frq_tag[TAG_SFS] = $urandom_range(1, 0);
        frq_tag[TAG_BIDX_LSB+:W_BIDX] = b[W_BIDX-1:0];
        if (b % (MIN_GAP + 3) == 0) commit($urandom_range(top_format, 0), $urandom_range(7, 0));
        if (b % 500 == 0) $display("random block %0d, %0d mismatches so far", b, errors);
        rst_n = !(b >= 1500 && b < 1503);
        if (b == 1500) $display("reset in mid-traffic");
        tick($urandom_range(3, 0) == 0);
      end
    end

    // Drain the pipeline so the last blocks reach every output
    frq_tag[TAG_COMMIT] = 1'b0;
    repeat (EVM_LATENCY + 1) tick(0);
    if (check_quality != 0 && segment_count != 0) judge_segments();
    if (test_name == "bias") judge_bias();
    if (test_name == "slip") judge_slips();
    $display("largest rotation from the PCPE rotation: %0d table steps", worst_step);
    $display("%0d output phases checked against the PCPE phase, %0d moved by the refinement",
             phase_pairs, refined_moved);
    if ((test_name == "refine" || test_name == "bias") && refined_moved == 0) begin
      errors++;
      $display("the refinement never moved the phase");
    end

    $display("%0d blocks, %0d error blocks, %0d EVM blocks compared, %0d mismatches",
             checked_blocks, checked_errors, checked_evm, errors);
    if (checked_blocks == 0 || checked_errors == 0 || checked_evm == 0)
      $display("TEST FAILED: nothing compared");
    else if (errors != 0) $display("TEST FAILED: %0d mismatches", errors);
    else if (evm_fail != 0) $display("TEST FAILED: phase not recovered in %0d segments", evm_fail);
    else if (bias_fail != 0) $display("TEST FAILED: mean phase error out of bound at %0d angles", bias_fail);
    else if (slip_fail != 0) $display("TEST FAILED: %0d slip checks failed", slip_fail);
    else $display("TEST PASSED");
    $finish;
  end

endmodule
