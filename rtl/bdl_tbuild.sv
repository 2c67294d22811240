// ============================================================================
// bdl_tbuild.sv : table-builder addressing and flags
// ============================================================================

module bdl_tbuild
  import bdl_pkg::*;
#(
    parameter bdl_cfg_t Cfg = bdl_pkg::BDL_CFG_DEFAULT,
    parameter logic CtxId = 1'b0,
    localparam int unsigned EntryIdxW = 5,
    localparam int unsigned ChainIdxW = 5,
    localparam int unsigned MaskWordW = COMB_TABLES * MASK_W
) (
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                 clear_i,
    input  logic                 start_i,
    input  logic [          2:0] build_slot_i,
    input  logic [MaskWordW-1:0] masks_i,
    input  logic [EntryIdxW-1:0] column_i,
    input  logic [ChainIdxW-1:0] table_i,
    input  logic [          5:0] kind_i,
    input  logic [          1:0] coord_i,
    input  logic                 write_i,
    output row_t                 row_o,
    output logic                 quad_o,
    input  logic                 step_i,
    input  logic [          1:0] action_i,
    input  logic [          5:0] source_i,
    input  logic                 flag_i,
    output logic                 flag_o,
    output logic                 build_ok_o,
    output logic                 fault_o
);

  // --------------------------------------------------------------------------
  // Types and widths
  // --------------------------------------------------------------------------
  localparam int unsigned TableIdxW = 2;
  localparam int unsigned BitIdxW = 3;
  localparam int unsigned ToothIdxW = 3;
  localparam int unsigned ScratchOffW = 7;
  localparam int unsigned ChainBases = COMB_TEETH * COMB_TABLES;
  localparam int unsigned TwiceRow = 96;
  localparam int unsigned VarStepW = $clog2(VAR_ENTRIES);
  localparam int unsigned VarBitW = $clog2(VAR_MASK_W);

  // Kinds 8 + i and 16 + i carry the tooth i in their low bits
  typedef enum logic [5:0] {
    TB_GRAY  = 6'd0,
    TB_FWD   = 6'd1,
    TB_BWD   = 6'd2,
    TB_STEP  = 6'd3,
    TB_CHAIN = 6'd4,
    TB_START = 6'd5
  } tb_kind_e;

  typedef enum logic [2:0] {
    TB_CLASS_FIXED = 3'd0,
    TB_CLASS_TOOTH = 3'd1,
    TB_CLASS_TWICE = 3'd2
  } tb_class_e;

  typedef enum logic [1:0] {
    TB_ACT_FLAG    = 2'd0,
    TB_ACT_FAILED  = 2'd1,
    TB_ACT_RELEASE = 2'd2
  } tb_action_e;

  // Flag sources of TB_ACT_FLAG, source_i[2:0], index in source_i[5:3]
  typedef enum logic [2:0] {
    TB_FLAG_GRAY  = 3'd0,
    TB_FLAG_TOOTH = 3'd1,
    TB_FLAG_VSTEP = 3'd2,
    TB_FLAG_VBIT  = 3'd3
  } tb_flag_e;

  localparam row_t ScratchBase = scratch_row(Cfg, CtxId);

  function automatic row_t entry_row(input logic [2:0] slot, input logic [TableIdxW-1:0] tbl,
                                     input logic [EntryIdxW-1:0] entry);
    row_t index;
    index = row_t'({tbl, entry});
    return slot_row(slot) + (index << 1) + index;
  endfunction

  // --------------------------------------------------------------------------
  // Walk position
  // --------------------------------------------------------------------------
  // s runs 1..31 while loop counter 0 counts 30..0; the passes run s 0..31.
  logic [EntryIdxW-1:0] step;
  logic [EntryIdxW-1:0] gray;
  logic [  BitIdxW-1:0] low_bit;
  logic [TableIdxW-1:0] tbl;
  logic [   MASK_W-1:0] table_mask;

  assign step       = EntryIdxW'(31) - column_i;
  assign gray       = step ^ (step >> 1);
  assign tbl        = table_i[TableIdxW-1:0];
  assign table_mask = masks_i[tbl*MASK_W+:MASK_W];

  always_comb begin
    low_bit = '0;
    for (int i = EntryIdxW - 1; i >= 0; i--) begin
      if (step[i]) begin
        low_bit = BitIdxW'(i);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Flags
  // --------------------------------------------------------------------------
  // Entering g(s) clears bit b(s) of the unmasked entry exactly when bit
  // b(s)+1 of s is set. The masked entry flips that bit again where the mask
  // bit is set. The k-table walk of VARMUL follows the same rule over 3 bits.
  logic [EntryIdxW:0] step_ext;
  /* verilator lint_off UNUSEDSIGNAL */  // only the bit at b(s) + 1 is wanted
  logic [EntryIdxW:0] step_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ToothIdxW-1:0] flag_index;
  logic [VarStepW:0] var_step;
  logic [VarBitW-1:0] var_bit;
  logic [VAR_MASK_W-1:0] var_mask;
  // Mask bits padded to the reach of their indices, which read zero past the end
  logic [2**ToothIdxW-1:0] table_bits;
  logic [2**VarBitW-1:0] var_bits;

  assign step_ext     = {1'b0, step};
  assign step_shifted = step_ext >> (low_bit + BitIdxW'(1));
  assign flag_index   = source_i[5:3];
  assign var_step     = {1'b0, flag_index};
  assign var_mask     = masks_i[VAR_MASK_W-1:0];
  assign table_bits   = (2 ** ToothIdxW)'(table_mask);
  assign var_bits     = (2 ** VarBitW)'(var_mask);

  always_comb begin
    var_bit = '0;
    for (int i = VarStepW - 1; i >= 0; i--) begin
      if (flag_index[i]) begin
        var_bit = VarBitW'(i);
      end
    end
  end

  always_comb begin
    unique case (tb_flag_e'(source_i[2:0]))
      TB_FLAG_GRAY:  flag_o = step_shifted[0] ^ table_bits[low_bit];
      TB_FLAG_TOOTH: flag_o = !table_bits[flag_index];
      TB_FLAG_VSTEP: flag_o = var_step[var_bit+VarBitW'(1)] ^ var_bits[var_bit];
      TB_FLAG_VBIT:  flag_o = var_bits[flag_index[VarBitW-1:0]];
      default:       flag_o = 1'b0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Row address
  // --------------------------------------------------------------------------
  row_t first_row;
  logic [ScratchOffW-1:0] chain_group;
  logic [ToothIdxW-1:0] tooth;

  assign chain_group = ScratchOffW'(ChainBases - 1) - ScratchOffW'(table_i);
  assign tooth       = kind_i[ToothIdxW-1:0];

  always_comb begin
    first_row = '0;
    quad_o    = 1'b0;
    unique case (tb_class_e'(kind_i[5:3]))
      TB_CLASS_FIXED: begin
        unique case (tb_kind_e'(kind_i))
          TB_GRAY:  first_row = entry_row(build_slot_i, tbl, gray);
          TB_FWD:   first_row = entry_row(build_slot_i, ~tbl, step);
          TB_BWD:   first_row = entry_row(build_slot_i, tbl, column_i);
          TB_START: first_row = entry_row(build_slot_i, tbl, '0);
          TB_STEP: begin
            first_row = ScratchBase + row_t'(TwiceRow) + row_t'({low_bit, 2'b00});
            quad_o    = 1'b1;
          end
          TB_CHAIN: begin
            first_row = ScratchBase + row_t'({chain_group, 2'b00});
            quad_o    = 1'b1;
          end
          default:  ;
        endcase
      end
      TB_CLASS_TOOTH: begin
        first_row = ScratchBase + row_t'({tooth, tbl, 2'b00});
        quad_o    = 1'b1;
      end
      TB_CLASS_TWICE: begin
        first_row = ScratchBase + row_t'(TwiceRow) + row_t'({tooth, 2'b00});
        quad_o    = 1'b1;
      end
      default: ;
    endcase
  end

  assign row_o = first_row + (write_i ? row_t'(coord_i) : '0);

  // --------------------------------------------------------------------------
  // Build flags
  // --------------------------------------------------------------------------
  logic failed_q;
  logic fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q <= 1'b0;
      fault_q  <= 1'b0;
    end else if (clear_i || start_i) begin
      failed_q <= 1'b0;
      fault_q  <= 1'b0;
    end else begin
      fault_q <= step_i && (tb_action_e'(action_i) == TB_ACT_RELEASE) && flag_i;
      if (step_i && (tb_action_e'(action_i) == TB_ACT_FAILED) && flag_i) begin
        failed_q <= 1'b1;
      end
    end
  end

  assign build_ok_o = !failed_q;
  assign fault_o    = fault_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_zeroized :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> !failed_q && !fault_q)
  else $error("table-builder flags survive clear");

  a_action :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_i |-> action_i != 2'd3)
  else $error("undefined table-builder action");

  a_flag_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_i && tb_action_e'(action_i) == TB_ACT_FLAG |-> source_i[2:0] <= 3'(TB_FLAG_VBIT))
  else $error("undefined table-builder flag source");
`endif

endmodule
