// Numeric formats and pipeline timing of the operand unpack and dot array.
package ywm_num_pkg;

  // STEP TIMING
  // Cycles from a step at the opc input to its C at the dot array and to its
  // result at the dot array output.
  localparam int unsigned OpcLatency = 1;
  localparam int unsigned CLatency = 2;
  localparam int unsigned StepLatency = 8;
  localparam int unsigned DotStages = StepLatency - OpcLatency;

  // OPERAND FORM
  localparam int unsigned SlotsPerUnit = 16;
  localparam int unsigned LanesPerUnit = 2 * SlotsPerUnit;  // slot s feeds lanes 2s and 2s+1
  localparam int unsigned HalvesPerSlot = 2;
  localparam int unsigned QuartersPerSlot = 4;
  localparam int unsigned HalfSigWidth = 8;
  localparam int unsigned QuarterSigWidth = 4;
  localparam int unsigned SlotSigWidth = HalvesPerSlot * HalfSigWidth;
  localparam int unsigned WideSigWidth = 11;  // 1.10
  localparam int unsigned ExpWidth = 10;  // signed, unbiased
  localparam int unsigned ProdExpWidth = ExpWidth + 1;
  localparam int unsigned Fp4ExpWidth = 2;  // floor(log2(2|x|)) of an FP4 element
  localparam int unsigned ScaleWidth = 8;

  // PRODUCTS
  localparam int unsigned WideProdWidth = 2 * WideSigWidth;  // 2.20
  localparam int unsigned WideProdFrac = 2 * (WideSigWidth - 1);
  localparam int unsigned HalfProdWidth = 2 * HalfSigWidth;  // 2.14, or an INT8 magnitude
  localparam int unsigned HalfProdFrac = 2 * (HalfSigWidth - 1);
  localparam int unsigned NarrowProdWidth = 8;  // 2.6, the FP8 bits of a half product

  // FP4 BLOCK PATHS
  // An FP4 product is the integer 4|a*b| on the grid of its scale block, so
  // each path sums 16 of them exactly before one alignment.
  localparam int unsigned Fp4Products = QuartersPerSlot * SlotsPerUnit;
  localparam int unsigned Fp4Paths = 4;
  localparam int unsigned Fp4PathProducts = Fp4Products / Fp4Paths;
  localparam int unsigned Fp4ProdWidth = 2 * QuarterSigWidth;
  localparam int unsigned Fp4PathSumWidth = 13;  // signed, 16 * 144 < 2^12

  // ALIGNMENT WINDOW
  // Bit 0 has weight 2^(emax-48). Products reach 2^(emax+1), and 57 magnitude
  // bits hold 65 terms below 4*2^emax, so the top bit is the sign.
  localparam int unsigned WindowFrac = 48;
  localparam int unsigned TermWidth = WindowFrac + 2;
  localparam int unsigned WindowWidth = 58;
  localparam int unsigned MagWidth = WindowWidth - 1;
  localparam int unsigned ShiftWidth = 6;
  localparam int unsigned CSigWidth = 24;  // 1.23

  // FP32 RESULT
  localparam int unsigned Fp32ExpBias = 127;
  localparam logic [31:0] Fp32CanonicalNan = 32'h7FC0_0000;
  localparam logic [30:0] Fp32InfMagnitude = 31'h7F80_0000;

  // Multiplier slot configuration, from the operand formats.
  typedef enum logic [1:0] {
    PM_WIDE   = 2'd0,  // one 11 x 11 product per slot (FP16, BF16, TF32)
    PM_NARROW = 2'd1,  // two 8 x 8 significand products (FP8)
    PM_INT    = 2'd2,  // two 8 x 8 magnitude products (INT8)
    PM_FP4    = 2'd3   // four products per slot with block scales
  } prod_mode_e;

  // Unpacked operands of one multiplier slot. A wide operand uses half 0 and
  // sig[10:0]. FP8 halves are 1.7 significands in sig[7:0] and sig[15:8],
  // INT8 halves are magnitudes there. FP4 quarter q is the integer 2|x| in
  // sig[4q+3:4q]. Halves use sign and zero bits 0 and 1.
  typedef struct packed {
    logic [QuartersPerSlot-1:0] sign;
    logic [QuartersPerSlot-1:0] zero;
    logic [HalvesPerSlot-1:0] infinite;
    logic [HalvesPerSlot-1:0] nan;
    logic [HalvesPerSlot-1:0][ExpWidth-1:0] exp;
    logic [QuartersPerSlot-1:0][Fp4ExpWidth-1:0] quarter_exp;
    logic [SlotSigWidth-1:0] sig;
  } slot_operand_t;

  typedef slot_operand_t [SlotsPerUnit-1:0] unit_operand_t;

  // 2:4 SELECT
  // Sparse B comes as four candidates per slot, one per group position, and
  // each A row gives every slot five one-hot selects. Select 0 picks half 0,
  // quarter 0 and sig[3:0], select 1 sig[7:4], select 2 quarter 2 and
  // sig[11:8], select 3 quarter 3 and sig[15:12], and select 4 the sign,
  // zero, class and exponent fields of half 1 and quarter 1.
  localparam int unsigned GroupPositions = 4;
  localparam int unsigned PositionWidth = 2;
  localparam int unsigned SlotSelects = 5;
  localparam int unsigned HalfOneSelect = 4;

  typedef logic [SlotSelects-1:0][GroupPositions-1:0] slot_select_t;
  typedef slot_select_t [SlotsPerUnit-1:0] unit_select_t;
  typedef unit_operand_t [GroupPositions-1:0] unit_choice_t;  // dense B in candidate 0

  // E8M0 scales of one A row or B column, one per FP4 block path.
  typedef struct packed {
    logic nan;  // a scale byte of the step is 0xFF
    logic [Fp4Paths-1:0][ScaleWidth-1:0] exp;  // biased
  } operand_scale_t;

  typedef struct packed {
    logic valid;
    logic err;  // duplicate 2:4 index
    logic [ywm_pkg::RowBlockWidth-1:0] err_row;
    logic [ywm_pkg::SparseGroupWidth-1:0] err_group;
    prod_mode_e mode;
    ywm_pkg::step_tag_t tag;
    unit_operand_t [ywm_pkg::BlockRows-1:0] a;
    unit_select_t [ywm_pkg::BlockRows-1:0] select;
    unit_choice_t [ywm_pkg::BlockCols-1:0] b;
    operand_scale_t [ywm_pkg::BlockRows-1:0] a_scale;
    operand_scale_t [ywm_pkg::BlockCols-1:0] b_scale;
  } opc_out_t;

  // Class and exponent of one product lane.
  typedef struct packed {
    logic used;  // lane is a term in this mode
    logic sign;
    logic zero;
    logic infinite;
    logic nan;  // NaN operand or infinity times zero
    logic [ProdExpWidth-1:0] exp;  // signed
  } lane_class_t;

endpackage
