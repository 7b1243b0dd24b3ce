// Derived constants shared by every unit
// Include after msl_cfg.vh inside the module body.

// Block geometry
localparam integer S = 2 * P;
localparam integer NFFT = 2 * S;
localparam integer LOG2_NFFT = $clog2(NFFT);
localparam integer CD_SPAN = S;
localparam integer SUB_LEN = 32;
localparam integer SUB_BLOCKS = P / SUB_LEN;
localparam integer SF_LEN = 8192;
localparam integer BLOCKS_PER_SF = SF_LEN / P;
localparam integer SYNC_LEN = 64;
localparam integer W_LANE = $clog2(P);

// Sample and symbol words
localparam integer W_ADC = 8;
localparam integer W_SMP = 10;
localparam integer W_SYM = 10;
localparam integer W_ERR = 12;
localparam integer W_PH = 16;
localparam integer W_COEF = 16;
localparam integer W_TAP = 16;
localparam integer W_TED = 24;
localparam integer W_FCORR = 24;
localparam integer W_EVM = 32;
localparam integer W_PEVM_CORR = 14;
localparam integer W_PEVM_POW = 22;
localparam integer W_LLR = 4;

// Packed bus widths
localparam integer W_ADC_BUS = S * W_ADC;
localparam integer W_SMP_BUS = S * 2 * W_SMP;
localparam integer W_SYM_BUS = P * 2 * W_SYM;

// Equalizer gradient group
localparam integer G = 16;
localparam integer W_ERR_BUS = G * 2 * W_ERR;
localparam integer W_PH_BUS = G * W_PH;
localparam integer W_EQ_TAPADDR = 6;

// Modulation formats
localparam [1:0] FMT_QPSK = 2'd0;
localparam [1:0] FMT_QAM16 = 2'd1;
localparam [1:0] FMT_QAM32 = 2'd2;
localparam [1:0] FMT_QAM64 = 2'd3;

// Constellation grid unit per format (symbol LSBs per odd-grid step)
localparam integer GRID_QPSK = 128;
localparam integer GRID_QAM16 = 64;
localparam integer GRID_QAM32 = 48;
localparam integer GRID_QAM64 = 40;

// Ring windows of the coarse frequency estimator, in 1/32 of the measured symbol power, and the
// final shift of each ring
localparam integer W_FRQ_R2 = 20;
localparam integer W_FRQ_EDGE = 22;
localparam integer W_FRQ_SHIFT = 4;
localparam integer FRQ_LEVEL_SHIFT = 14;
localparam integer FRQ_QAM16_INNER_HIGH = 13;
localparam integer FRQ_QAM16_OUTER_LOW = 44;
localparam integer FRQ_QAM32_INNER_HIGH = 6;
localparam integer FRQ_QAM32_MIDDLE_LOW = 26;
localparam integer FRQ_QAM32_MIDDLE_HIGH = 32;
localparam integer FRQ_QAM64_INNER_HIGH = 3;
localparam integer FRQ_QAM64_MIDDLE_LOW = 12;
localparam integer FRQ_QAM64_MIDDLE_HIGH = 15;
localparam integer FRQ_QAM64_OUTER_LOW = 69;
localparam [W_FRQ_SHIFT-1:0] FRQ_SHIFT_QPSK = 4'd14;
localparam [W_FRQ_SHIFT-1:0] FRQ_SHIFT_QAM16_INNER = 4'd8;
localparam [W_FRQ_SHIFT-1:0] FRQ_SHIFT_QAM16_OUTER = 4'd14;
localparam [W_FRQ_SHIFT-1:0] FRQ_SHIFT_QAM32_INNER = 4'd7;
localparam [W_FRQ_SHIFT-1:0] FRQ_SHIFT_QAM32_MIDDLE = 4'd12;
localparam [W_FRQ_SHIFT-1:0] FRQ_SHIFT_QAM64_INNER = 4'd8;
localparam [W_FRQ_SHIFT-1:0] FRQ_SHIFT_QAM64_MIDDLE = 4'd12;
localparam [W_FRQ_SHIFT-1:0] FRQ_SHIFT_QAM64_OUTER = 4'd15;

// Block tag fields
localparam integer TAG_VALID = 0;
localparam integer TAG_SFS = 1;
localparam integer TAG_COMMIT = 2;
localparam integer TAG_PRE = 3;
localparam integer TAG_EPOCH = 4;
localparam integer TAG_ALIGNED = 5;
localparam integer TAG_BIDX_LSB = 6;
localparam integer W_BIDX = 8;
localparam integer W_TAG = TAG_BIDX_LSB + W_BIDX;

// Shadowed settings bus fields
localparam integer W_SKEW = 10;
localparam integer W_DMP_SCALE = 6;
localparam integer CFG_FMT_LSB = 0;
localparam integer CFG_CPR_A_LSB = 2;
localparam integer W_CPR_A = 3;
localparam integer CFG_CD_BANK_LSB = 5;
localparam integer CFG_ING_DC_SHIFT_LSB = 6;
localparam integer CFG_ING_GS_SHIFT_LSB = 10;
localparam integer W_SHIFT = 4;
localparam integer CFG_TIM_KP_LSB = 14;
localparam integer CFG_TIM_KI_LSB = 19;
localparam integer W_GAIN = 5;
localparam integer CFG_EQ_MU_CMA_LSB = 24;
localparam integer CFG_EQ_MU_RDE_LSB = 28;
localparam integer CFG_EQ_MU_DD_LSB = 32;
localparam integer CFG_FRQ_KC_LSB = 36;
localparam integer CFG_FRQ_KP_LSB = 41;
localparam integer CFG_FRQ_KI_LSB = 46;
localparam integer CFG_ING_SKEW_LSB = 55;
localparam integer CFG_DMP_SCALE_LSB = 95;
localparam integer CFG_DMP_LABEL_LSB = 128;
localparam integer LBL_QPSK_OFS = 0;
localparam integer LBL_QAM16_OFS = 8;
localparam integer LBL_QAM32_OFS = 72;
localparam integer LBL_QAM64_OFS = 232;
localparam integer W_DMP_LABEL = 616;
localparam integer W_CFG = CFG_DMP_LABEL_LSB + W_DMP_LABEL;

// Reset values of the estimator and loop settings
// Each is a stable setting, because the Gram-Schmidt estimators adapt from reset release and the
// loops may start before software applies its own settings.
localparam [W_SHIFT-1:0] CFG_ING_DC_SHIFT_RESET = 4'd8;
localparam [W_SHIFT-1:0] CFG_ING_GS_SHIFT_RESET = 4'd8;
localparam [W_GAIN-1:0] CFG_TIM_KP_RESET = 5'd2;
localparam [W_GAIN-1:0] CFG_TIM_KI_RESET = 5'd0;
localparam [3:0] CFG_EQ_MU_CMA_RESET = 4'd7;
localparam [3:0] CFG_EQ_MU_RDE_RESET = 4'd9;
localparam [3:0] CFG_EQ_MU_DD_RESET = 4'd8;
localparam [W_GAIN-1:0] CFG_FRQ_KC_RESET = 5'd6;
localparam [W_GAIN-1:0] CFG_FRQ_KP_RESET = 5'd1;
localparam [W_GAIN-1:0] CFG_FRQ_KI_RESET = 5'd3;

// Sequencer modes
localparam [1:0] EQ_MODE_HOLD = 2'd0;
localparam [1:0] EQ_MODE_CMA = 2'd1;
localparam [1:0] EQ_MODE_RDE = 2'd2;
localparam [1:0] EQ_MODE_DD = 2'd3;
localparam [1:0] FRQ_MODE_HOLD = 2'd0;
localparam [1:0] FRQ_MODE_COARSE = 2'd1;
localparam [1:0] FRQ_MODE_TRACK = 2'd2;

// Stages of the coarse frequency estimate
localparam integer W_FRQ_STAGE = 2;
localparam [W_FRQ_STAGE-1:0] FRQ_STAGE_A = 2'd0;
localparam [W_FRQ_STAGE-1:0] FRQ_STAGE_B = 2'd1;
localparam [W_FRQ_STAGE-1:0] FRQ_STAGE_C = 2'd2;

// Unit latencies in cycles, input register to output register
localparam integer L_ING = 11;
localparam integer L_TIM = 9;
localparam integer L_CDC = 6 * LOG2_NFFT + 5;
localparam integer L_EQ = 8;
localparam integer L_FRQ = 4;
localparam integer L_CPR = 79 + 3 * (4 / SUB_BLOCKS);
localparam integer L_CPR_ERR = 31 + 4 / SUB_BLOCKS;
localparam integer L_FRM = 5;
localparam integer L_DMP = 10;

// Register interface
localparam integer W_PADDR = 12;
localparam integer W_SF = 32;
localparam integer W_TDLY = $clog2(S) + 2;
localparam integer W_TPH = 16;
localparam integer W_STATUS = 32;
localparam integer W_PERR = 8;
localparam integer W_SLIP = $clog2(2 * SUB_BLOCKS + 1);

// AXI4-Stream LLR output
localparam integer LLR_SLOTS = FMT_SUPPORT[3] ? 6 : 5;
localparam integer W_TDATA = 2 * P * LLR_SLOTS * W_LLR;
localparam integer TUSER_PAYLOAD_LSB = 0;
localparam integer TUSER_FMT_LSB = 2 * P;
localparam integer TUSER_BIDX_LSB = TUSER_FMT_LSB + 2;
localparam integer TUSER_SFS = TUSER_BIDX_LSB + W_BIDX;
localparam integer TUSER_GAP = TUSER_SFS + 1;
localparam integer W_TUSER = TUSER_GAP + 1;
