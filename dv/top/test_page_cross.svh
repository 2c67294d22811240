// ============================================================================
// test_page_cross.svh : operand reads across 4 KiB boundaries
// ============================================================================

  localparam logic [63:0] PageArea = 64'h0100_0000;
  localparam int unsigned PageMargin = 64;
  localparam int unsigned PageWindowWords = (2 * PageMargin + 256) / 8;

  // Operand bytes of each mode, from the operand table of the datasheet
  static function automatic int unsigned page_opnd_bytes(input job_t j);
    unique case (j.desc.mode)
      MODE_COMMITN:              return 32 * int'(j.desc.num_bases);
      MODE_BUILD, MODE_VALIDATE: return 32;
      default:                   return 64;
    endcase
  endfunction

  // Job of mode index m (COMMIT2, COMMITN, VARMUL, BUILD, REDUCE, VALIDATE)
  static function automatic job_t page_job(input int k, input int m, input curve_e curve,
                                    input logic [63:0] addr);
    job_t j;
    fe_t [7:0] s;
    int first = 2 * int'(curve);
    for (int i = 0; i < 8; i++) s[i] = rand_fe();
    unique case (m)
      0: j = job_commit(k, curve, 2, slot_list(first, first + 1), s);
      1: begin
        j = job_commitn(k, curve, 8, slot_list(first, first + 1, first + 1, first, first,
                                               first + 1, first, first + 1), s);
      end
      2: j = job_point(k, MODE_VARMUL, curve, compress(rand_point(curve)), rand_fe());
      3: j = job_build(k, curve, 6 + k, compress(rand_point(curve)));
      4: j = job_reduce(k, curve, rand_wide());
      default: j = job_point(k, MODE_VALIDATE, curve, compress(rand_point(curve)));
    endcase
    j.fixed_addr = 1'b1;
    j.desc.opnd_addr = addr;
    return j;
  endfunction

  // Read counts of the words around an operand
  static task automatic page_counts(input logic [63:0] addr, output int unsigned counts[PageWindowWords]);
    for (int w = 0; w < PageWindowWords; w++) begin
      u_mem.get_read_count(addr - 64'(PageMargin) + 64'(8 * w), counts[w]);
    end
  endtask

  // Every operand word read once and no word around it read at all
  static task automatic page_check_reads(input job_t j, input int unsigned start_counts[PageWindowWords]);
    int unsigned end_counts[PageWindowWords];
    int unsigned bytes = page_opnd_bytes(j);
    int unsigned reads;
    int unsigned peak;
    int unsigned violations;
    logic [63:0] word;
    bit in_operand;

    page_counts(j.desc.opnd_addr, end_counts);
    for (int w = 0; w < PageWindowWords; w++) begin
      word   = j.desc.opnd_addr - 64'(PageMargin) + 64'(8 * w);
      in_operand = (8 * w >= PageMargin) && (8 * w < PageMargin + bytes);
      if (end_counts[w] - start_counts[w] != (in_operand ? 1 : 0)) begin
        fail($sformatf(
             "context %0d %s %s, operand at %h (%0d bytes): word %h read %0d times, expected %0d",
             j.ctx, j.desc.mode.name(), j.desc.curve.name(), j.desc.opnd_addr, bytes, word,
             end_counts[w] - start_counts[w], in_operand ? 1 : 0));
      end
    end
    u_mem.get_stats(reads, peak, violations);
    if (violations != 0) begin
      fail($sformatf("context %0d %s, operand at %h: %0d bursts broke the AXI4 rules", j.ctx,
                     j.desc.mode.name(), j.desc.opnd_addr, violations));
    end
  endtask

  static task automatic page_run_context(input int k);
    int unsigned start_counts[PageWindowWords];
    for (int i = 0; i < queue_jobs[k].size(); i++) begin
      job_t j = queue_jobs[k][i];
      j.desc.result_addr = default_result_addr(k, prod[k]);
      j.desc.status_addr = default_status_addr(k, prod[k]);
      page_counts(j.desc.opnd_addr, start_counts);
      run_job(j);
      if (j.sw.code != ST_OK) begin
        fail($sformatf("context %0d %s, operand at %h: status %s", k, j.desc.mode.name(),
                       j.desc.opnd_addr, j.sw.code.name()));
      end
      page_check_reads(j, start_counts);
      queue_jobs[k][i] = j;
    end
  endtask

  static task automatic page_run(input string what);
    int jobs = queue_jobs[0].size() + queue_jobs[1].size();
    u_mem.set_stalls($urandom_range(5, 40), $urandom_range(5, 40), $urandom_range(5, 40),
                     $urandom_range(5, 40), $urandom_range(5, 40));
    fork
      page_run_context(0);
      page_run_context(1);
    join
    $display("INFO %0d jobs with operands %s", jobs, what);
    clear_queues();
  endtask

  static task automatic test_page_cross();
    logic [63:0] top[4];
    logic [63:0] addr;
    int lowest;
    job_t j;

    share_common_slots();

    // Every 8-byte offset in the last 64 bytes of a page, each job on its
    // own pair of pages
    clear_queues();
    for (int o = 0; o < 8; o++) begin
      for (int m = 0; m < 6; m++) begin
        for (int k = 0; k < 2; k++) begin
          addr = PageArea + 64'h2000 * 64'(48 * k + 6 * o + m) + 64'h0fc0 + 64'(8 * o);
          queue_jobs[k].push_back(page_job(k, m, curve_e'((o + m + k) % 2), addr));
        end
      end
    end
    page_run("in the last 64 bytes of a page");

    // Below 4 GiB and 8 GiB, below 2^63 and in the last two pages of the
    // address space, one crossing offset per mode
    top = '{64'h0000_0001_0000_0000, 64'h0000_0002_0000_0000, 64'h8000_0000_0000_0000,
            64'hffff_ffff_ffff_f000};
    for (int b = 0; b < 4; b++) begin
      for (int m = 0; m < 6; m++) begin
        j = page_job(b % 2, m, curve_e'((b + m) % 2), '0);
        lowest = (page_opnd_bytes(j) == 32) ? 5 : (page_opnd_bytes(j) == 64) ? 1 : 0;
        j.desc.opnd_addr = top[b] - 64'h40 + 64'(8 * $urandom_range(lowest, 7));
        queue_jobs[b%2].push_back(j);
      end
    end

    // Operands that end on the last byte below 4 GiB and below 2^64
    j = page_job(0, 2, CURVE_ED25519, 64'h0000_0000_ffff_ffc0);
    queue_jobs[0].push_back(j);
    j = page_job(0, 5, CURVE_JUBJUB, 64'h0000_0000_ffff_ffe0);
    queue_jobs[0].push_back(j);
    j = page_job(1, 1, CURVE_JUBJUB, 64'hffff_ffff_ffff_ff00);
    queue_jobs[1].push_back(j);
    j = page_job(1, 4, CURVE_ED25519, 64'hffff_ffff_ffff_ffc0);
    queue_jobs[1].push_back(j);
    j = page_job(1, 5, CURVE_ED25519, 64'hffff_ffff_ffff_ffe0);
    queue_jobs[1].push_back(j);
    page_run("below 4 GiB, 8 GiB, 2^63 and 2^64");
    u_mem.set_stalls(0, 0, 0, 0, 0);
  endtask
