// Data rate figures

// One ID streaming 32-byte reads over lines that are all in the cache
class akg_test_read_hit_one_id extends akg_repl_test;
  int unsigned lines = 512;

  function new(akg_env env);
    super.new(env);
    name = "read_hit_one_id";
  endfunction

  virtual task body();
    bit [39:0] base = 40'h00_0D00_0000;
    akg_axi_burst list[$];
    akg_axi_burst b;
    int unsigned reads;
    int unsigned low;
    int unsigned high;
    int unsigned first_log;
    int unsigned hits;
    int unsigned others;
    longint unsigned replays_before;
    real rate;
    real ar_interval;

    // Bring every line in with a whole-line write, which allocates without a fetch
    for (int unsigned i = 0; i < lines; i++) begin
      b = line_op(1, base + 40'(64 * i), -1, 0);
      note_write(b);
      send(b);
    end
    env.drain();
    wait_quiet();
    akg_report::info($sformatf("%s: %0d lines written", name, lines));

    // Stream consecutive half-lines on ID 0 with R always ready
    env.axi.rready_pct = 100;
    model.log.delete();
    model.keep_log = 1;
    first_log = model.log.size();
    replays_before = model.replays;
    reads = 2 * lines;
    for (int unsigned i = 0; i < reads; i++) begin
      b = make(0, base + 40'(32 * i), 0, 5, BURST_INCR, 0, 0);
      list.push_back(b);
      send(b);
    end
    foreach (list[i]) env.axi.wait_done(list[i], 100000);
    model.keep_log = 0;
    foreach (list[i])
      expect_true(list[i].done && list[i].rresp[0] == RESP_OKAY, $sformatf("%s: %s failed", name, list[i].describe()));

    // Every read must have hit
    hits = 0;
    others = 0;
    for (int unsigned i = first_log; i < model.log.size(); i++) begin
      if (model.log[i].outcome == OUT_HIT) hits++;
      else others++;
    end
    expect_true(hits == reads && others == 0,
                $sformatf("%s: %0d of %0d reads hit, %0d took another outcome", name, hits, reads, others));

    // Measure between the first and last eighth, from R beat to R beat
    low = reads / 8;
    high = reads - reads / 8;
    rate = real'(high - low) * 32.0 / real'(list[high].done_cycle - list[low].done_cycle);
    ar_interval = real'(list[high].addr_cycle - list[low].addr_cycle) / real'(high - low);
    measure($sformatf("read hits, one ID, %s build, 32-byte reads", build_name()), rate, 28.0, 1, "bytes per cycle");
    akg_report::info($sformatf("%s: AR taken every %0.2f cycles and R beats every %0.2f cycles over the same reads", name,
                               ar_interval, real'(list[high].done_cycle - list[low].done_cycle) / real'(high - low)));
    akg_report::info($sformatf("%s: %0d reads, %0d replays", name, reads, model.replays - replays_before));
    wait_quiet();

    // Stream the same reads on random IDs for comparison
    list.delete();
    for (int unsigned i = 0; i < reads; i++) begin
      b = make(0, base + 40'(32 * i), 0, 5, BURST_INCR, -1, 0);
      list.push_back(b);
      send(b);
    end
    foreach (list[i]) env.axi.wait_done(list[i], 100000);
    foreach (list[i])
      expect_true(list[i].done && list[i].rresp[0] == RESP_OKAY, $sformatf("%s: %s failed", name, list[i].describe()));
    akg_report::info($sformatf("%s: on random IDs AR is taken every %0.2f cycles, %0.2f bytes per cycle", name,
                               real'(list[high].addr_cycle - list[low].addr_cycle) / real'(high - low),
                               real'(high - low) * 32.0 / real'(list[high].done_cycle - list[low].done_cycle)));
    wait_quiet();
    summary();
  endtask
endclass

// Return the rate test of the given name, or null
function automatic akg_test akg_create_rate_test(string name, akg_env env);
  akg_test_read_hit_one_id read_hit_one_id;
  case (name)
    "read_hit_one_id": begin read_hit_one_id = new(env); return read_hit_one_id; end
    default: return null;
  endcase
endfunction
