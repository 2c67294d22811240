// ============================================================================
// tb_slot_iso.sv : random run of the slot isolation miter
// ============================================================================

module tb_slot_iso;
  import bdl_pkg::*;

  localparam int unsigned Cycles = 20000;

  logic              clk = 1'b0;
  logic              rst_n = 1'b1;
  bdl_sb_req_t       sb_own;
  bdl_sb_req_t       sb_left;
  bdl_sb_req_t       sb_right;
  logic              flush_own;
  logic        [1:0] flush_other;
  logic              eb_busy_own;
  logic        [1:0] eb_busy_other;
  logic              ram_busy_own;
  logic        [1:0] ram_busy_other;
  int unsigned       seed = 1;

  always #5 clk = ~clk;

  // Reset falls after time 0, so the flops take it before the first edge
  initial #1 rst_n = 1'b0;

  bdl_slot_iso u_iso (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .sb_own_i        (sb_own),
      .sb_left_i       (sb_left),
      .sb_right_i      (sb_right),
      .flush_own_i     (flush_own),
      .flush_other_i   (flush_other),
      .eb_busy_own_i   (eb_busy_own),
      .eb_busy_other_i (eb_busy_other),
      .ram_busy_own_i  (ram_busy_own),
      .ram_busy_other_i(ram_busy_other)
  );

  // Random word with a sparse read set
  function automatic bdl_sb_req_t random_word();
    bdl_sb_req_t word;
    word.valid   = ($urandom % 4) != 0;
    word.rd      = SB_RES'(1) << ($urandom % SB_RES);
    word.mul_en  = $urandom % 2;
    word.mul_dst = 5'($urandom % BANK_DEPTH);
    word.alu_wr  = ($urandom % 2) ? SB_RES'(1) << ($urandom % SB_RES) : '0;
    word.eb_rd   = ($urandom % 8) == 0;
    word.ram     = ($urandom % 8) == 0;
    return word;
  endfunction

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    {sb_own, sb_left, sb_right} = '0;
    {flush_own, flush_other, eb_busy_own, eb_busy_other, ram_busy_own, ram_busy_other} = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Stimulus
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      sb_own         = random_word();
      sb_left        = random_word();
      sb_right       = random_word();
      flush_own      = ($urandom % 500) == 0;
      flush_other    = {($urandom % 300) == 0, ($urandom % 300) == 0};
      eb_busy_own    = ($urandom % 6) == 0;
      eb_busy_other  = 2'($urandom);
      ram_busy_own   = ($urandom % 6) == 0;
      ram_busy_other = 2'($urandom);
    end

    $display("PASS tb_slot_iso");
    $finish;
  end

endmodule
