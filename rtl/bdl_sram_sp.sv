// ============================================================================
// bdl_sram_sp.sv : single-port RAM wrapper
// ============================================================================

module bdl_sram_sp #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 260
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

`ifndef SYNTHESIS
  // ==========================================================================
  // Simulation model
  // ==========================================================================
  logic [Width-1:0] mem[Depth];
  logic [Width-1:0] rdata_q;

  // Plain always, not always_ff, because the test tasks below also write mem
  always @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

  // Test hooks
  task automatic flip_bit(input int unsigned row, input int unsigned bit_idx);
    if (row >= Depth || bit_idx >= Width) begin
      $error("flip_bit outside the array: row %0d bit %0d", row, bit_idx);
    end else begin
      mem[row][bit_idx] = ~mem[row][bit_idx];
    end
  endtask

  // Fills every bit, parity included, as the macros do at power-up
  task automatic randomize_contents(input int unsigned seed);
    int unsigned state;
    state = seed | 32'd1;
    for (int unsigned row = 0; row < Depth; row++) begin
      for (int unsigned bit_idx = 0; bit_idx < Width; bit_idx += 32) begin
        state ^= state << 13;
        state ^= state >> 17;
        state ^= state << 5;
        for (int unsigned offset = 0; offset < 32; offset++) begin
          if (bit_idx + offset < Width) begin
            mem[row][bit_idx+offset] = state[offset];
          end
        end
      end
    end
  endtask

`else
  // ==========================================================================
  // IHP SG13G2 macros
  // ==========================================================================
  // Macro pins: A_MEN enable, A_WEN write, A_REN read, A_BM bit write mask,
  // A_DLY read timing select (tied high), A_BIST_* test port (tied off).
  localparam int unsigned LaneW = 64;
  localparam int unsigned Lanes = 4;
  localparam int unsigned ParityW = Width - Lanes * LaneW;
  localparam int unsigned Banks = 3;

  // Banks of one lane, in row order. The last bank runs past the top row,
  // which costs less area than the smaller macros that would fit exactly.
  function automatic int unsigned bank_depth(input int unsigned bank);
    if (Depth == 4992) begin
      return (bank < 2) ? 2048 : 1024;
    end
    case (bank)
      0:       return 2048;
      1:       return 512;
      default: return 256;
    endcase
  endfunction

  function automatic int unsigned bank_base(input int unsigned bank);
    int unsigned base;
    base = 0;
    for (int unsigned index = 0; index < bank; index++) begin
      base += bank_depth(index);
    end
    return base;
  endfunction

  if (!((Depth == 4992 || Depth == 2688) && Width == 260)) begin : g_unsupported
    $error("bdl_sram_sp: no macro mapping for %0d x %0d", Depth, Width);
  end

  // Each bank takes the low address bits, so its base must be a multiple
  // of its depth
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_check
    if (bank_base(bank) % bank_depth(bank) != 0) begin : g_unaligned
      $error("bdl_sram_sp: bank %0d at row %0d is not aligned", bank, bank_base(bank));
    end
  end

  // Bank decode
  logic [Banks-1:0] bank_hit;
  logic [Banks-1:0] bank_read_q;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_hit[bank] = (32'(addr_i) >= bank_base(bank)) &&
          (32'(addr_i) < bank_base(bank) + bank_depth(bank));
    end
  end

  // Registered one-hot decode steers the held read data to the output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_read_q <= '0;
    end else if (req_i && !we_i) begin
      bank_read_q <= bank_hit;
    end
  end

  // Data lanes
  logic [Lanes-1:0][Banks-1:0][LaneW-1:0] lane_dout;
  logic [Lanes-1:0][LaneW-1:0] lane_rdata;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      localparam int unsigned BankDepth = bank_depth(bank);
      localparam int unsigned BankAddrW = $clog2(BankDepth);

      logic                 men;
      logic [BankAddrW-1:0] addr;
      logic [    LaneW-1:0] din;
      logic [    LaneW-1:0] dout;

      assign men = req_i && bank_hit[bank];
      assign addr = addr_i[BankAddrW-1:0];
      assign din = wdata_i[lane*LaneW+:LaneW];
      assign lane_dout[lane][bank] = dout;

      if (BankDepth == 2048) begin : g_2048
        RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
            .A_CLK      (clk_i),
            .A_MEN      (men),
            .A_WEN      (we_i),
            .A_REN      (!we_i),
            .A_ADDR     (addr),
            .A_DIN      (din),
            .A_DLY      (1'b1),
            .A_DOUT     (dout),
            .A_BM       ({LaneW{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end else if (BankDepth == 1024) begin : g_1024
        RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
            .A_CLK      (clk_i),
            .A_MEN      (men),
            .A_WEN      (we_i),
            .A_REN      (!we_i),
            .A_ADDR     (addr),
            .A_DIN      (din),
            .A_DLY      (1'b1),
            .A_DOUT     (dout),
            .A_BM       ({LaneW{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end else if (BankDepth == 512) begin : g_512
        RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
            .A_CLK      (clk_i),
            .A_MEN      (men),
            .A_WEN      (we_i),
            .A_REN      (!we_i),
            .A_ADDR     (addr),
            .A_DIN      (din),
            .A_DLY      (1'b1),
            .A_DOUT     (dout),
            .A_BM       ({LaneW{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end else begin : g_256
        RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
            .A_CLK      (clk_i),
            .A_MEN      (men),
            .A_WEN      (we_i),
            .A_REN      (!we_i),
            .A_ADDR     (addr),
            .A_DIN      (din),
            .A_DLY      (1'b1),
            .A_DOUT     (dout),
            .A_BM       ({LaneW{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end
    end

  end

  // Read data of the bank that was read last
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_rdata[lane] = '0;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        lane_rdata[lane] |= lane_dout[lane][bank] & {LaneW{bank_read_q[bank]}};
      end
    end
  end

  assign rdata_o[Lanes*LaneW-1:0] = lane_rdata;

  // Parity bits in one 4096x8 macro. Above 4,096 rows each word holds the
  // parity nibbles of two rows, row bit 12 picking the nibble, and a write
  // masks off the other row's nibble.
  localparam int unsigned ParityMacroW = 8;
  localparam int unsigned ParityRows = 4096;
  localparam int unsigned ParityNibbles = (Depth > ParityRows) ? 2 : 1;

  if (ParityW != ParityMacroW / 2) begin : g_parity_width
    $error("bdl_sram_sp: %0d parity bits do not fill a nibble", ParityW);
  end

  logic [ParityMacroW-1:0] parity_din;
  logic [ParityMacroW-1:0] parity_bm;
  logic [ParityMacroW-1:0] parity_dout;
  logic                    parity_high;
  logic                    parity_high_q;

  assign parity_din = {2{wdata_i[Width-1-:ParityW]}};

  if (ParityNibbles == 2) begin : g_parity_pair
    assign parity_high = addr_i[$clog2(ParityRows)];
  end else begin : g_parity_single
    assign parity_high = 1'b0;
  end

  assign parity_bm = parity_high ? 8'hF0 : 8'h0F;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_high_q <= 1'b0;
    end else if (req_i && !we_i) begin
      parity_high_q <= parity_high;
    end
  end

  assign rdata_o[Width-1-:ParityW] = parity_high_q ? parity_dout[ParityMacroW-1-:ParityW]
                                                   : parity_dout[ParityW-1:0];

  RM_IHPSG13_1P_4096x8_c3_bm_bist u_parity (
      .A_CLK      (clk_i),
      .A_MEN      (req_i),
      .A_WEN      (we_i),
      .A_REN      (!we_i),
      .A_ADDR     (addr_i[$clog2(ParityRows)-1:0]),
      .A_DIN      (parity_din),
      .A_DLY      (1'b1),
      .A_DOUT     (parity_dout),
      .A_BM       (parity_bm),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0)
  );
`endif

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // Lint takes the reset in disable iff for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  a_addr_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> 32'(addr_i) < Depth);

  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_i));

  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !$isunknown({we_i, addr_i}));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
