// Bollard-SSF shared definitions
//
// Included inside each module body, so it carries no include guard.

// Code limits
localparam integer BOL_MAX_WEIGHT = 8;
localparam integer BOL_MAX_ADJ = 16;
localparam integer BOL_MAX_CHECK_GENS = 16;
localparam integer BOL_MAX_QUBIT_CHECKS = 8;
localparam integer BOL_SUBSETS = 255;

// Index and count widths at the largest build
localparam integer BOL_QUBIT_W = 11;
localparam integer BOL_GEN_W = 10;
localparam integer BOL_CHECK_W = 10;
localparam integer BOL_NQ_W = 12;
localparam integer BOL_NG_W = 11;
localparam integer BOL_WEIGHT_W = 4;
localparam integer BOL_ADJ_COUNT_W = 5;
localparam integer BOL_CHECK_GENS_W = 5;
localparam integer BOL_QUBIT_CHECKS_W = 4;
localparam integer BOL_MASK_W = 8;
localparam integer BOL_RANK_W = 7;
localparam integer BOL_GAIN_W = 5;
localparam integer BOL_SIZE_W = 4;
localparam integer BOL_FLIPS_W = 11;
localparam integer BOL_CYCLES_W = 16;
localparam integer BOL_ROUND_W = 16;
localparam integer BOL_EPOCH_TAG_W = 2;

// Adjacency banks, bank = XOR fold of the generator index
localparam integer BOL_ADJ_BANKS = 8;
localparam integer BOL_ADJ_BANK_W = 3;

// Generator-to-qubit entry: weight, then eight 11-bit qubit slots
localparam integer BOL_G2Q_W = BOL_WEIGHT_W + BOL_MAX_WEIGHT * BOL_QUBIT_W;
localparam integer BOL_G2Q_QUBIT_LSB = BOL_WEIGHT_W;

// Adjacency entry: weight, count, then sixteen {mask, check} slots
localparam integer BOL_ADJ_SLOT_W = BOL_MASK_W + BOL_CHECK_W;
localparam integer BOL_ADJ_COUNT_LSB = BOL_WEIGHT_W;
localparam integer BOL_ADJ_SLOT_LSB = BOL_WEIGHT_W + BOL_ADJ_COUNT_W;
localparam integer BOL_ADJ_W = BOL_ADJ_SLOT_LSB + BOL_MAX_ADJ * BOL_ADJ_SLOT_W;

// Check-to-generator entry: count, then sixteen 10-bit generator slots
localparam integer BOL_C2G_W = BOL_CHECK_GENS_W + BOL_MAX_CHECK_GENS * BOL_GEN_W;
localparam integer BOL_C2G_GEN_LSB = BOL_CHECK_GENS_W;

// Qubit-to-check entry: count, then eight 10-bit check slots
localparam integer BOL_Q2C_W = BOL_QUBIT_CHECKS_W + BOL_MAX_QUBIT_CHECKS * BOL_CHECK_W;
localparam integer BOL_Q2C_CHECK_LSB = BOL_QUBIT_CHECKS_W;

// Generator entry on the loader write bus: the adjacency entry, then the
// eight qubit slots
localparam integer BOL_GEN_QUBIT_LSB = BOL_ADJ_W;
localparam integer BOL_GEN_ENTRY_W = BOL_ADJ_W + BOL_MAX_WEIGHT * BOL_QUBIT_W;

// Widest entry on the loader write bus
localparam integer BOL_ENTRY_W = BOL_GEN_ENTRY_W;

// Table select on the loader write bus and in the table address map
localparam [1:0] BOL_TABLE_GEN = 2'd0;
localparam [1:0] BOL_TABLE_CHECK = 2'd1;
localparam [1:0] BOL_TABLE_QUBIT = 2'd2;
localparam [1:0] BOL_TABLE_RESERVED = 2'd3;
localparam [1:0] BOL_TABLE_EXTENDED = 2'd3;

// Extended table: sub-table select and one 64-bit word per entry
localparam integer BOL_TBL_SUB_LSB = 16;
localparam integer BOL_TBL_EXT_INDEX_W = 13;
localparam [1:0] BOL_SUB_PLACEMENT = 2'd0;
localparam [1:0] BOL_SUB_SCHEDULE = 2'd1;
localparam [1:0] BOL_SUB_LOGICAL = 2'd2;
localparam [1:0] BOL_SUB_RESERVED = 2'd3;

// Table address map, byte addresses on the AXI4 port
localparam integer BOL_TBL_ADDR_W = 21;
localparam integer BOL_TBL_LANE_BIT = 20;
localparam integer BOL_TBL_TABLE_LSB = 18;
localparam integer BOL_TBL_GEN_WORDS_LOG2 = 4;
localparam integer BOL_TBL_CHECK_WORDS_LOG2 = 3;
localparam integer BOL_TBL_QUBIT_WORDS_LOG2 = 2;
localparam integer BOL_TBL_GEN_LAST_WORD = 10;
localparam integer BOL_TBL_CHECK_LAST_WORD = 4;
localparam integer BOL_TBL_QUBIT_LAST_WORD = 2;

// Loader violation kinds
localparam [3:0] BOL_VIOL_NONE = 4'd0;
localparam [3:0] BOL_VIOL_WEIGHT = 4'd1;
localparam [3:0] BOL_VIOL_ADJ_COUNT = 4'd2;
localparam [3:0] BOL_VIOL_QUBIT_INDEX = 4'd3;
localparam [3:0] BOL_VIOL_CHECK_INDEX = 4'd4;
localparam [3:0] BOL_VIOL_MASK = 4'd5;
localparam [3:0] BOL_VIOL_QUBIT_DEGREE = 4'd6;
localparam [3:0] BOL_VIOL_GENS_COUNT = 4'd7;
localparam [3:0] BOL_VIOL_GEN_INDEX = 4'd8;
localparam [3:0] BOL_VIOL_CHECKS_COUNT = 4'd9;
localparam [3:0] BOL_VIOL_ENTRY_RANGE = 4'd10;
localparam [3:0] BOL_VIOL_WORD_ORDER = 4'd11;
localparam [3:0] BOL_VIOL_ADJ_ORDER = 4'd12;
localparam [3:0] BOL_VIOL_PLACEMENT = 4'd13;
localparam [3:0] BOL_VIOL_SCHEDULE = 4'd14;
localparam [3:0] BOL_VIOL_LOGICAL = 4'd15;

// VIOLATION register fields
localparam integer BOL_VREG_VALID_BIT = 31;
localparam integer BOL_VREG_LANE_BIT = 30;
localparam integer BOL_VREG_TABLE_LSB = 28;
localparam integer BOL_VREG_KIND_LSB = 24;
localparam integer BOL_VREG_DETAIL_LSB = 20;
localparam integer BOL_VREG_SUB_LSB = 18;
localparam integer BOL_VREG_ENTRY_W = 16;

// Placement violation details
localparam [3:0] BOL_PLACE_DUPLICATE = 4'd0;
localparam [3:0] BOL_PLACE_MISSING = 4'd1;

// Schedule violation details
localparam [3:0] BOL_SCHED_BANK = 4'd0;
localparam [3:0] BOL_SCHED_OUTSIDE = 4'd1;
localparam [3:0] BOL_SCHED_FIRST_OPEN = 4'd2;
localparam [3:0] BOL_SCHED_LAST_CLOSED = 4'd3;
localparam [3:0] BOL_SCHED_SPAN = 4'd4;
localparam [3:0] BOL_SCHED_EDGES = 4'd5;
localparam [3:0] BOL_SCHED_CHECKS = 4'd6;
localparam [3:0] BOL_SCHED_EMPTY = 4'd7;
localparam [3:0] BOL_SCHED_OPEN_END = 4'd8;
localparam [3:0] BOL_SCHED_ROW = 4'd9;

// Stop codes
localparam [3:0] BOL_STOP_ZERO = 4'd0;
localparam [3:0] BOL_STOP_CONVERGED = 4'd1;
localparam [3:0] BOL_STOP_FLIP_CAP = 4'd2;
localparam [3:0] BOL_STOP_DEADLINE = 4'd3;
localparam [3:0] BOL_STOP_FRAMING = 4'd4;
localparam [3:0] BOL_STOP_NO_CODE = 4'd5;
localparam [3:0] BOL_STOP_BP_FAULT = 4'd6;
localparam [3:0] BOL_STOP_READOUT_LIMIT = 4'd7;

// Round kinds carried from the ingest to the lanes
localparam [1:0] BOL_ROUND_DECODE = 2'd0;
localparam [1:0] BOL_ROUND_FRAMING = 2'd1;
localparam [1:0] BOL_ROUND_NO_CODE = 2'd2;
localparam [1:0] BOL_ROUND_READOUT = 2'd3;

// Per-round parameter bundle, latched at a frame's first beat
localparam integer BOL_PRM_FLIP_CAP_LSB = 0;
localparam integer BOL_PRM_DEADLINE_LSB = 11;
localparam integer BOL_PRM_BP_ITERS_LSB = 27;
localparam integer BOL_PRM_BP_SCALE_LSB = 32;
localparam integer BOL_PRM_BP_PRIOR_LSB = 36;
localparam integer BOL_PRM_BP_RESERVE_LSB = 43;
localparam integer BOL_PRM_READOUT_LIMIT_LSB = 59;
localparam integer BOL_PRM_SOFT_BIT = 75;
localparam integer BOL_PRM_LLR_LSB = 76;
localparam integer BOL_PARAMS_W = 188;
localparam integer BOL_BP_ITERS_W = 5;
localparam integer BOL_BP_SCALE_W = 4;
localparam integer BOL_BP_PRIOR_W = 7;

// Stream formats
localparam integer BOL_AXIS_W = 64;
localparam integer BOL_SYN_USER_W = 1;
localparam integer BOL_COR_USER_W = 3;
localparam [1:0] BOL_BEAT_CORRECTION = 2'd0;
localparam [1:0] BOL_BEAT_STATUS = 2'd1;
localparam [1:0] BOL_BEAT_READOUT = 2'd2;
// Inside the lane FIFOs only: a status beat that parity beats follow
localparam [1:0] BOL_BEAT_STATUS_READOUT = 2'd3;
localparam integer BOL_SLOT_W = 16;
localparam integer BOL_SLOT_VALID_BIT = 15;

// Status beat fields
localparam integer BOL_ST_ROUND_LSB = 0;
localparam integer BOL_ST_FLIPS_LSB = 16;
localparam integer BOL_ST_BP_ITERS_LSB = 27;
localparam integer BOL_ST_SEEDED_LSB = 32;
localparam integer BOL_ST_CYCLES_LSB = 44;
localparam integer BOL_ST_STOP_LSB = 60;

// Register map, byte addresses on the AXI4-Lite port
localparam integer BOL_REG_ADDR_W = 8;
localparam [7:0] BOL_REG_ID = 8'h00;
localparam [7:0] BOL_REG_FEATURES = 8'h04;
localparam [7:0] BOL_REG_SIZE = 8'h08;
localparam [7:0] BOL_REG_CONTROL = 8'h10;
localparam [7:0] BOL_REG_STATUS = 8'h14;
localparam [7:0] BOL_REG_VIOLATION = 8'h18;
localparam [7:0] BOL_REG_FLIP_CAP = 8'h20;
localparam [7:0] BOL_REG_DEADLINE = 8'h24;
localparam [7:0] BOL_REG_BP_ITERS = 8'h28;
localparam [7:0] BOL_REG_BP_SCALE = 8'h2C;
localparam [7:0] BOL_REG_BP_PRIOR = 8'h30;
localparam [7:0] BOL_REG_BP_RESERVE = 8'h34;
localparam [7:0] BOL_REG_READOUT_LIMIT = 8'h38;
localparam [7:0] BOL_REG_NUM_LOGICALS = 8'h3C;
localparam [7:0] BOL_REG_NUM_QUBITS = 8'h40;
localparam [7:0] BOL_REG_X_GENS = 8'h44;
localparam [7:0] BOL_REG_Z_GENS = 8'h48;
localparam [7:0] BOL_REG_BP_BEATS = 8'h4C;
localparam [7:0] BOL_REG_ROUNDS = 8'h50;
localparam [7:0] BOL_REG_OVERRUNS = 8'h54;
localparam [7:0] BOL_REG_DEADLINE_STOPS = 8'h58;
localparam [7:0] BOL_REG_FRAMING_ERRORS = 8'h5C;
localparam [7:0] BOL_REG_NO_CODE_ROUNDS = 8'h60;
localparam [7:0] BOL_REG_READOUTS = 8'h64;
localparam [7:0] BOL_REG_READOUT_LIMIT_STOPS = 8'h68;
localparam [7:0] BOL_REG_ERRORS = 8'h70;
localparam [7:0] BOL_REG_IRQ_ENABLE = 8'h74;
localparam [7:0] BOL_REG_WINDOW = 8'h78;
localparam [7:0] BOL_REG_SOFT = 8'h7C;
localparam [7:0] BOL_REG_LLR_SHADOW0 = 8'h80;
localparam [7:0] BOL_REG_LLR_SHADOW1 = 8'h84;
localparam [7:0] BOL_REG_LLR_SHADOW2 = 8'h88;
localparam [7:0] BOL_REG_LLR_SHADOW3 = 8'h8C;
localparam [7:0] BOL_REG_LLR_TABLE0 = 8'h90;
localparam [7:0] BOL_REG_LLR_TABLE1 = 8'h94;
localparam [7:0] BOL_REG_LLR_TABLE2 = 8'h98;
localparam [7:0] BOL_REG_LLR_TABLE3 = 8'h9C;

localparam [31:0] BOL_BUILD_ID = 32'h424F_4C01;

// Reset values of the per-round parameters
localparam [10:0] BOL_FLIP_CAP_RESET = 11'd1024;
localparam [15:0] BOL_DEADLINE_RESET = 16'd1000;
localparam [4:0] BOL_BP_ITERS_RESET = 5'd8;
localparam [4:0] BOL_BP_ITERS_LIMIT = 5'd16;
localparam [3:0] BOL_BP_SCALE_RESET = 4'd12;
localparam [6:0] BOL_BP_PRIOR_RESET = 7'd16;
localparam [15:0] BOL_BP_RESERVE_RESET = 16'd300;
localparam [15:0] BOL_READOUT_LIMIT_RESET = 16'd8000;

// CONTROL command bits
localparam integer BOL_CTL_LOAD_REQUEST = 0;
localparam integer BOL_CTL_LOAD_COMMIT = 1;
localparam integer BOL_CTL_FRAME_CLEAR = 2;
localparam integer BOL_CTL_COUNTER_CLEAR = 3;
localparam integer BOL_CTL_LLR_APPLY = 4;

// STATUS bits
localparam integer BOL_STS_LOAD_PENDING = 0;
localparam integer BOL_STS_CLEAR_BUSY = 1;
localparam integer BOL_STS_LOAD_MODE = 2;
localparam integer BOL_STS_CODE_VALID = 3;
localparam integer BOL_STS_FRAME_CLEAR_BUSY = 4;
localparam integer BOL_STS_COMMIT_REFUSED = 5;
localparam integer BOL_STS_IDLE = 6;
localparam integer BOL_STS_UNWRITTEN = 7;
localparam integer BOL_STS_BAD_GEOMETRY = 8;
localparam integer BOL_STS_VIOLATION = 9;

// WINDOW register: pending W in the low field, effective W at bit 16
localparam integer BOL_WINDOW_W = 2;
localparam integer BOL_WINDOW_EFFECTIVE_LSB = 16;
localparam [1:0] BOL_WINDOW_SINGLE = 2'd1;
localparam [1:0] BOL_WINDOW_TWO_LAYERS = 2'd2;

// Soft reliabilities
// A soft syndrome frame follows its hard section with each lane's classes,
// sixteen per beat in check order (check 16k + i in bits 4i+3:4i of the
// lane's beat k). The LLR table maps a class to a magnitude in posterior
// units, four 7-bit entries per register, one per byte.
localparam integer BOL_FEATURES_SOFT_BIT = 3;
localparam integer BOL_CLASS_W = 4;
localparam integer BOL_CLASSES = 16;
localparam integer BOL_CLASSES_PER_BEAT = 16;
localparam integer BOL_SOFT_INDEX_W = 6;
localparam integer BOL_LLR_W = 7;
localparam integer BOL_LLR_TABLE_W = BOL_CLASSES * BOL_LLR_W;
localparam [6:0] BOL_LLR_RESET = 7'd127;

// ERRORS bits, sticky, write one to clear
localparam integer BOL_ERR_OVERRUN = 0;
localparam integer BOL_ERR_FRAMING = 1;
localparam integer BOL_ERR_VIOLATION = 2;
localparam integer BOL_ERR_COMMIT_REFUSED = 3;
localparam integer BOL_ERR_DEADLINE = 4;
localparam integer BOL_ERR_NO_CODE = 5;
localparam integer BOL_ERR_BP_FAULT = 6;
localparam integer BOL_ERR_READOUT_DONE = 7;
localparam integer BOL_ERR_READOUT_LIMIT = 8;
localparam integer BOL_ERR_W = 9;

// Readout decoder
// A mask row of the logical table is four 64-bit words at entry
// qubit * 4 + word, whatever the build's operator limit.
localparam integer BOL_LOGICAL_LIMIT = 256;
localparam integer BOL_LOGICALS_W = 9;
localparam integer BOL_LOGICAL_WORD_W = 64;
localparam integer BOL_LOGICAL_WORDS = 4;
localparam integer BOL_LOGICAL_WORD_SEL_W = 2;
localparam integer BOL_READOUT_BANKS = 8;
localparam integer BOL_READOUT_BANK_W = 3;

// BP pre-decoder
localparam integer BOL_BP_BANKS = 128;
localparam integer BOL_BP_BANK_W = 7;
localparam integer BOL_BP_PROCS = 32;
localparam integer BOL_BP_PROC_W = 5;
localparam integer BOL_BP_PORTS = 4;
localparam integer BOL_BP_PORT_BANKS = 32;
localparam integer BOL_BP_DELAY = 8;
localparam integer BOL_BP_SPAN = 3;
localparam integer BOL_BP_MAX_EDGES = 8;
localparam integer BOL_BP_EDGE_W = 3;
localparam integer BOL_BP_MAX_BEATS = 256;
localparam integer BOL_BP_BEAT_W = 8;
localparam integer BOL_BP_BEATS_W = 9;
localparam integer BOL_BP_MAG_W = 5;
localparam integer BOL_BP_MAG_MAX = 31;
localparam integer BOL_BP_POST_W = 8;
localparam integer BOL_BP_POST_MAX = 127;
localparam integer BOL_BP_ROW_W = 4;
localparam integer BOL_BP_SEEDED_W = 12;
localparam integer BOL_BP_ITER_OVERHEAD = 3;

// Check states per BP processor: twice the even share of the build's
// generators, at least BOL_BP_PROC_CHECKS_MIN, rounded up to a power of two
// (64 at 1,024 generators, 16 at 256). The loader refuses a schedule that
// starts more checks on one processor.
localparam integer BOL_BP_PROC_CHECKS_MIN = 8;

// Every module that includes this header declares the function, so a child
// instance's copy hides its parent's. The copies are identical.
/* verilator lint_off VARHIDDEN */
function integer bol_bp_proc_checks;
  input integer max_gens;
  integer share;
  begin
    share = (2 * max_gens + BOL_BP_PROCS - 1) / BOL_BP_PROCS;
    if (share < BOL_BP_PROC_CHECKS_MIN) begin
      share = BOL_BP_PROC_CHECKS_MIN;
    end
    bol_bp_proc_checks = 1 << $clog2(share);
  end
endfunction
/* verilator lint_on VARHIDDEN */

// BP schedule word: four port fields, check index, first and last flags
localparam integer BOL_BP_WORD_W = 64;
localparam integer BOL_BP_PORT_FIELD_W = 12;
localparam integer BOL_BP_PORT_VALID_BIT = 11;
localparam integer BOL_BP_PORT_ROW_LSB = 5;
localparam integer BOL_BP_PORT_OFFSET_W = 5;
localparam integer BOL_BP_CHECK_LSB = 48;
localparam integer BOL_BP_FIRST_BIT = 60;
localparam integer BOL_BP_LAST_BIT = 61;

// BP placement word: qubit index and valid bit
localparam integer BOL_BP_PLACE_W = 16;
localparam integer BOL_BP_PLACE_VALID_BIT = 15;

// Lane border
// Every signal between a lane and the shared units passes one register on
// each side of the border, so it reaches the lane's units BOL_BORDER_IN
// cycles after the shared units drive it, and the shared units
// BOL_BORDER_OUT cycles after a lane's unit drives it. The shared units
// mask a lane's flags for BOL_BORDER_SETTLE cycles after a command, until
// the lane's answer to it has come back.
localparam integer BOL_BORDER_IN = 2;
localparam integer BOL_BORDER_OUT = 2;
localparam integer BOL_BORDER_SETTLE = BOL_BORDER_IN + BOL_BORDER_OUT;

// Deadline guard: the lane stops this many cycles before the deadline so
// that its status beat crosses the border and reaches the output port in
// time.
localparam integer BOL_STATUS_GUARD = 24;
localparam integer BOL_DEADLINE_GUARD = BOL_STATUS_GUARD + BOL_BORDER_OUT;

// Output FIFO depth per lane, in beats
// Each lane counts the free entries of its FIFO itself, starting from the
// depth, and a freed entry reaches its count a border round trip after it
// leaves, so the FIFO is that many beats deeper than the 32 that keep an
// unstalled output from holding a commit back.
localparam integer BOL_COR_ROOM = 32;
localparam integer BOL_COR_FIFO_DEPTH = BOL_COR_ROOM + BOL_BORDER_IN + BOL_BORDER_OUT;
localparam integer BOL_COR_ROOM_W = 6;
