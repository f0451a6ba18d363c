// Refused write-through inside a burst

class akg_test_refused_burst_order extends akg_directed_test;
  function new(akg_env env);
    super.new(env);
    name = "refused_burst_order";
  endfunction

  // Record the bytes that a write leaves in every line but one
  function void note_write_except(akg_axi_burst b, bit [33:0] skipped);
    int unsigned low;
    int unsigned high;
    bit [39:0] beat;
    for (int unsigned i = 0; i < b.beats(); i++) begin
      b.lanes(i, low, high);
      beat = b.beat_addr(i);
      if (beat[39:6] == skipped) continue;
      beat[4:0] = 5'd0;
      for (int unsigned k = low; k <= high; k++)
        if (b.wstrb[i][k]) shadow[beat+40'(k)] = b.wdata[i][k*8+:8];
    end
  endfunction

  virtual task body();
    bit [39:0] base = 40'h00_3006_c000;
    bit [39:0] block;
    bit [33:0] refused;
    bit [31:0] all_groups;
    bit slverr;
    bit mixed;
    akg_axi_burst wrap;
    akg_axi_burst later;
    akg_axi_burst holder;
    akg_axi_burst b;
    int unsigned cached[3] = '{4, 6, 7};
    int unsigned earlier;
    all_groups = (32'd1 << (env.ways / 4)) - 1;
    watch_memory();

    for (int round = 0; round < 8; round++) begin
      block = base + 40'(round * 'h200);
      mixed = round % 2;
      refused = (block >> 6) + 34'($urandom_range(3));

      // Cache lines 4, 6 and 7 of the block in partition 0, so the burst hits there
      if (mixed) begin
        foreach (cached[k]) begin
          b = line_op(1, block + 40'(cached[k] * 64), -1, 0);
          note_write(b);
          run_one(b);
        end
      end

      // Keep a read of another line open across the writes and the reads that check them.
      // The scoreboard folds a write into its image once no open read is older than its B, and
      // the writes must stay unfolded for the reads to meet them as in a busy slice.
      env.mem.fixed_latency = 4000;
      holder = line_op(0, base + 40'h1_0000 + 40'(round * 64), 8'h17, 0);
      earlier = fetches_of(holder.addr);
      send(holder);
      for (int cycle = 0; cycle < 2000 && fetches_of(holder.addr) == earlier; cycle++) idle(1);
      idle(2);
      expect_true(fetches_of(holder.addr) > earlier,
                  $sformatf("refused_burst_order: %s sent no fetch in 2000 cycles", holder.describe()));
      env.mem.fixed_latency = 0;

      // Leave partition 1 without groups, so its misses write through
      env.apb.write(AKG_SLC_GMASK_OFFSET(1), 32'd0, slverr);
      expect_true(!slverr, "refused_burst_order: GMASK1 write answered PSLVERR");
      env.mem.b_error_line[refused] = RESP_SLVERR;

      // Send a WRAP write over the whole block that wraps inside line 6, then a later write of
      // the same ID with every other byte strobed over lines 4 to 6
      wrap = make(1, block + 40'h1a0, 15, 5, BURST_WRAP, 8'h42, 1);
      later = make(1, block + 40'h100 + 40'($urandom_range(63)), 3, 5, BURST_INCR, 8'h42, 1);
      foreach (later.wstrb[i]) later.wstrb[i] &= 32'h5555_5555 << (round % 2);
      send(wrap);
      send(later);
      env.axi.wait_done(wrap, 50000);
      env.axi.wait_done(later, 50000);
      expect_true(wrap.done && wrap.bresp == RESP_SLVERR,
                  $sformatf("refused_burst_order: %s answered %0d, memory refused line %09h", wrap.describe(),
                            wrap.bresp, refused));
      expect_true(later.done && later.bresp == RESP_OKAY,
                  $sformatf("refused_burst_order: %s answered %0d", later.describe(), later.bresp));
      note_write_except(wrap, refused);
      note_write(later);

      // Read every line of the block back
      env.mem.b_error_line.delete();
      env.apb.write(AKG_SLC_GMASK_OFFSET(1), all_groups, slverr);
      for (int i = 0; i < 8; i++) check_line(block + 40'(i * 64), "refused_burst_order");
      expect_true(!holder.done, $sformatf("refused_burst_order: %s done before the reads of round %0d", holder.describe(),
                                          round));
      env.axi.wait_done(holder, 50000);
      expect_true(holder.done, $sformatf("refused_burst_order: %s did not complete", holder.describe()));
      akg_report::info($sformatf("refused_burst_order: round %0d (%s) done, line %09h refused", round,
                                 mixed ? "hits and write-throughs" : "write-throughs", refused));
    end
  endtask
endclass

function automatic akg_test akg_create_refused_burst_test(string name, akg_env env);
  akg_test_refused_burst_order refused_burst_order;
  case (name)
    "refused_burst_order": begin refused_burst_order = new(env); return refused_burst_order; end
    default: return null;
  endcase
endfunction
