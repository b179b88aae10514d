// =============================================================================
// ring_sample.svh : sampled corruption of free-ring lines
// =============================================================================

localparam int RGS_SAMPLES = 8;
localparam int RGS_PER_ROUND = 3;

// -----------------------------------------------------------------------------
// redo_corrupt_ring_sample
// -----------------------------------------------------------------------------
// Single bits, then bursts of 2 to 32 bits, each in its own ring line ahead of
// the head. A round of writes and a commit takes the head past them, and each
// must be skipped with RING_LINE_BAD and none of its pointers handed out (10.6).
task automatic t_redo_corrupt_ring_sample();
  int g, k, n, nbits, first, ring_k, bad0, bad1, hits, used;
  int line_k[RGS_PER_ROUND], line_bits[RGS_PER_ROUND], ptrs[RGS_PER_ROUND][15];
  logic [511:0] d;
  logic [31:0] head;
  string what;
  redo_start_or_stop(RS_PAGES, RS_RATIO, 5 * RS_PAGES * 64 + 1, 0);
  next_boundary("capture", g);
  wait_commits(1, 300000, "capture commit");
  k = 0;
  for (int r = 0; k < RGS_SAMPLES && r < RGS_SAMPLES; r++) begin
    mram_check($sformatf("round %0d: before", r), 1);
    head = sb_head[sb_cur];
    cnt_read(CNT_RING_BAD, bad0);
    irq_clear_all();
    reg_write(R_ERRLOG_CLEAR, 0);

    // Ring lines 3, 8 and 13 past the head, which the allocator has not read yet
    n = 0;
    for (int i = 0; i < RGS_PER_ROUND && k < RGS_SAMPLES; i++) begin
      ring_k = (int'(head[30:4]) + 3 + 5 * i) % ring_lines();
      nbits = k < RGS_SAMPLES / 2 ? 1 : 2 + urand(31);
      first = urand(512 - nbits + 1);
      d = ring_line(ring_k);
      check(ring_line_ok(d) && ring_seen_on[ring_k], $sformatf("round %0d: ring line %0d not a good written line",
            r, ring_k));
      for (int w = 0; w < 15; w++) ptrs[i][w] = int'(d[32*w+:24]);
      u_mram.flip_bits(36'(mr_ring_base) + 36'(ring_k * 64), first, nbits);
      line_k[i] = ring_k;
      line_bits[i] = nbits;
      $display("redo_corrupt_ring_sample sample %0d: %0d bits from bit %0d of ring line %0d", k, nbits, first,
               ring_k);
      n++;
      k++;
    end

    // Every line of the generation, so the commit takes more than the corrupt lines hold
    write_all_lines(1);
    l2_idle();
    cnt_read(CNT_COMMITS, used);
    next_boundary($sformatf("round %0d", r), g);
    wait_commits(used + 1, 300000, $sformatf("round %0d commit", r));
    rs_quiet($sformatf("round %0d", r));
    mram_check($sformatf("round %0d: after the commit", r), 1);
    rs_log_read();
    cnt_read(CNT_RING_BAD, bad1);
    check(places_between(head, sb_head[sb_cur]) > 15 * (4 + 5 * (RGS_PER_ROUND - 1)), $sformatf(
          "round %0d: the head moved %0d places, not past the corrupt lines", r, places_between(head,
          sb_head[sb_cur])));
    for (int i = 0; i < n; i++) begin
      hits = 0;
      for (int e = 0; e < rs_log_n; e++)
      if (int'(rs_log_d0[e][7:0]) == EV_RING_LINE_BAD && rs_log_d2[e] == 32'(mr_ring_base) + 32'(line_k[i] * 64))
        hits++;
      used = 0;
      for (int w = 0; w < 15; w++) if (ptrs[i][w] > 0 && ptrs[i][w] < MCK_POOL && ref_pool[ptrs[i][w]]) used++;
      check(hits == 1, $sformatf("round %0d: %0d RING_LINE_BAD events for ring line %0d", r, hits, line_k[i]));
      check(used == 0, $sformatf("round %0d: %0d pointers of bad ring line %0d referenced", r, used, line_k[i]));
      ct_add(CT_RING, line_bits[i], hits == 1 && used == 0);
    end
    check(bad1 - bad0 == n, $sformatf("round %0d: counter 15 rose by %0d for %0d bad ring lines", r, bad1 - bad0, n));
    ct_report("redo_corrupt_ring_sample", $sformatf("after round %0d", r), CT_RING, CT_RING);
  end
  ct_figures("redo_corrupt_ring_sample", CT_RING, CT_RING);
  check(ct_all(CT_RING) && ct_inj[CT_RING][0] + ct_inj[CT_RING][1] == RGS_SAMPLES,
        "a corrupted free-ring line was not detected");
  compare_dram("redo_corrupt_ring_sample");
  redo_end("redo_corrupt_ring_sample");
endtask

// -----------------------------------------------------------------------------
// Selection
// -----------------------------------------------------------------------------
initial begin
  test_names.push_back("redo_corrupt_ring_sample");
end

initial begin : run_redo_corrupt_ring_sample
  wait (tests_go);
  if (test_name == "redo_corrupt_ring_sample") begin
    t_redo_corrupt_ring_sample();
    finish_test();
  end
end
