// Replacement state test environment for one build
module tb_repl_env #(
    parameter WAYS = 16,
    parameter SETS = 2048,
    parameter NAME = "large",
    parameter SEED = 1
) (
    input wire clk,
    output reg done,
    output integer passed,
    output integer failed
);
  import repl_model_pkg::*;

  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam GROUPS = WAYS / 4;
  localparam STATE_W = 2 * WAYS + ((GROUPS > 1) ? $clog2(GROUPS) : 1) + 1;

  reg rst_n;
  reg rd_valid;
  reg [SET_W-1:0] rd_set;
  reg [GROUPS-1:0] group_mask;
  reg [WAYS-1:0] rsv;
  reg [WAYS-1:0] dirty;
  reg upd_valid;
  reg upd_promote;
  reg [WAY_W-1:0] upd_way;
  reg upd_alloc;
  wire victim_valid;
  wire [WAY_W-1:0] victim_way;
  wire victim_dirty;
  wire t3_err;
  wire init_done;

  akg_repl #(
      .WAYS(WAYS),
      .SETS(SETS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .tp_rp_rd_valid(rd_valid),
      .tp_rp_rd_set(rd_set),
      .tp_rp_t3_group_mask(group_mask),
      .tp_rp_t3_rsv(rsv),
      .tp_rp_t3_dirty(dirty),
      .rp_t3_victim_valid(victim_valid),
      .rp_t3_victim_way(victim_way),
      .rp_t3_victim_dirty(victim_dirty),
      .rp_t3_err(t3_err),
      .tp_rp_upd_valid(upd_valid),
      .tp_rp_upd_promote(upd_promote),
      .tp_rp_upd_way(upd_way),
      .tp_rp_upd_alloc(upd_alloc),
      .rp_init_done(init_done)
  );

  repl_model model;

  // Ops in flight, index = stage
  bit st_valid[5];
  int st_set[5];
  bit st_found[5];
  int st_group[5];

  // Phase knobs
  int pool[$];
  int p_rd;
  int p_commit;
  int p_promote;
  int p_alloc;
  int p_flip;
  int p_block;
  bit bottom_bias;

  // Phase counters
  int errors;
  int checks;
  int forwards;
  int flips;
  int errs_seen;
  int no_victim;

  function automatic int pct(int p);
    return ($urandom % 100) < p;
  endfunction

  task automatic note_fail(string what);
    errors++;
    if (errors <= 10) $error("[%s] %s", NAME, what);
  endtask

  task automatic clear_stim();
    rd_valid = 0;
    rd_set = 0;
    group_mask = 0;
    rsv = 0;
    dirty = 0;
    upd_valid = 0;
    upd_promote = 0;
    upd_way = 0;
    upd_alloc = 0;
  endtask

  task automatic clear_pipe();
    for (int i = 0; i < 5; i++) st_valid[i] = 0;
  endtask

  function automatic bit in_flight(int set);
    for (int i = 0; i < 5; i++) if (st_valid[i] && st_set[i] == set) return 1;
    return 0;
  endfunction

  // Flip one bit, or two bits that keep parity, of an idle row
  task automatic inject_flip();
    int set;
    int first;
    int second;
    set = pool[$urandom%pool.size()];
    if (in_flight(set)) return;
    first = $urandom % STATE_W;
    u_dut.u_state_ram.flip_bit(set, first);
    model.row[set][first] ^= 1'b1;
    if (pct(60)) begin
      // Pair a position bit with a counter or parity bit, or two positions
      if (pct(50)) second = 2 * WAYS + ($urandom % (STATE_W - 2 * WAYS));
      else second = $urandom % (2 * WAYS);
      if (second == first) second = (first + 1) % STATE_W;
      u_dut.u_state_ram.flip_bit(set, second);
      model.row[set][second] ^= 1'b1;
    end
    flips++;
  endtask

  // Run one cycle: drive at the falling edge, check T3, update the model
  task automatic cycle(bit allow_new);
    bit found;
    int way;
    int group;
    bit err;
    bit [15:0] mask16;
    bit [15:0] rsv16;
    @(negedge clk);
    for (int i = 4; i > 0; i--) begin
      st_valid[i] = st_valid[i-1];
      st_set[i]   = st_set[i-1];
      st_found[i] = st_found[i-1];
      st_group[i] = st_group[i-1];
    end
    clear_stim();

    // New op at T0
    st_valid[0] = allow_new && pct(p_rd);
    st_set[0] = (pool.size() > 0 && pct(90)) ? pool[$urandom%pool.size()] : $urandom % SETS;
    rd_valid = st_valid[0];
    rd_set = st_set[0];

    // Update at T4
    if (st_valid[4] && pct(p_commit)) begin
      upd_valid   = 1;
      upd_alloc   = st_found[4] && pct(p_alloc);
      upd_promote = pct(p_promote);
      if (bottom_bias && pct(70))
        upd_way = model.bottom_of(st_set[4], $urandom % GROUPS) + (pct(25) ? 1 : 0);
      else upd_way = $urandom % WAYS;
    end

    // Mask and reservations at T3
    if (st_valid[3]) begin
      group_mask = pct(80) ? $urandom : (pct(70) ? {GROUPS{1'b1}} : 0);
      rsv = pct(30) ? $urandom & $urandom & $urandom : 0;
      dirty = $urandom;
    end

    if (p_flip > 0 && pct(p_flip)) inject_flip();
    #1;

    // Older commit first, then the op behind it sees it
    if (upd_valid) begin
      if (st_valid[3] && st_set[3] == st_set[4]) forwards++;
      model.commit(st_set[4], upd_promote, upd_way, upd_alloc, st_group[4]);
    end

    if (st_valid[3]) begin
      if (pct(p_block)) begin
        // Reserve every bottom way of the set
        for (int g = 0; g < GROUPS; g++) rsv[model.bottom_of(st_set[3], g)] = 1'b1;
        #1;
      end
      mask16 = group_mask;
      rsv16  = rsv;
      model.victim(st_set[3], mask16, rsv16, found, way, group, err);
      st_found[3] = found;
      st_group[3] = group;
      checks++;
      if (err) errs_seen++;
      if (!found) no_victim++;
      if (victim_valid !== found || (found && victim_way !== way[WAY_W-1:0]) || t3_err !== err)
        note_fail($sformatf(
                  "set %0d: victim %0b/%0d err %0b, expected %0b/%0d err %0b",
                  st_set[3],
                  victim_valid,
                  victim_way,
                  t3_err,
                  found,
                  way,
                  err
                  ));
      // The dirty flag follows the victim way, found or not
      if (victim_dirty !== dirty[victim_way])
        note_fail($sformatf("set %0d: victim dirty %0b, way %0d has %0b", st_set[3], victim_dirty,
                            victim_way, dirty[victim_way]));
    end else if (victim_valid !== 1'b0 || t3_err !== 1'b0)
      note_fail("output raised without an op at T3");
  endtask

  // Compare every row with the model after the pipe drains
  task automatic check_rows(string phase);
    int bad;
    bit [63:0] got;
    for (int i = 0; i < 6; i++) cycle(0);
    bad = 0;
    for (int s = 0; s < SETS; s++) begin
      got = 64'(u_dut.u_state_ram.peek(s));
      if (got != model.row[s]) begin
        bad++;
        if (bad <= 3)
          note_fail($sformatf("%s: row %0d is %h, expected %h", phase, s, got, model.row[s]));
      end
    end
  endtask

  task automatic reset_and_init(string phase);
    int cycles;
    @(negedge clk);
    clear_stim();
    clear_pipe();
    rst_n = 0;
    repeat (3) @(negedge clk);
    if (victim_valid !== 1'b0 || t3_err !== 1'b0 || init_done !== 1'b0)
      note_fail({phase, ": outputs not quiet in reset"});
    rst_n  = 1;
    cycles = 0;
    while (init_done !== 1'b1 && cycles < SETS + 10) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles < SETS || cycles > SETS + 1)
      note_fail($sformatf("%s: walk took %0d cycles for %0d sets", phase, cycles, SETS));
    model = new(WAYS, SETS);
    $display("[%s] %s: walk done after %0d cycles", NAME, phase, cycles);
  endtask

  task automatic set_knobs(int rd, int commit, int promote, int alloc, int flip, int block,
                           bit bias);
    p_rd = rd;
    p_commit = commit;
    p_promote = promote;
    p_alloc = alloc;
    p_flip = flip;
    p_block = block;
    bottom_bias = bias;
  endtask

  task automatic start_phase();
    errors = 0;
    checks = 0;
    forwards = 0;
    flips = 0;
    errs_seen = 0;
    no_victim = 0;
  endtask

  task automatic end_phase(string phase);
    $display(
        "[%s] %s: %0d checks, %0d same-set forwards, %0d flips, %0d errors seen, %0d without victim, %0d mismatches",
        NAME, phase, checks, forwards, flips, errs_seen, no_victim, errors);
    if (errors == 0) passed++;
    else failed++;
  endtask

  task automatic run(string phase, int cycles);
    start_phase();
    for (int i = 0; i < cycles; i++) cycle(1);
    check_rows(phase);
    end_phase(phase);
  endtask

  initial begin
    int seed;
    done   = 0;
    passed = 0;
    failed = 0;
    rst_n  = 0;
    clear_stim();
    clear_pipe();
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed * 7 + SEED));
    model = new(WAYS, SETS);

    // Walk and rows after reset
    start_phase();
    reset_and_init("init");
    check_rows("init");
    end_phase("init");

    // Counter walks the groups on back-to-back allocations
    pool = '{5};
    set_knobs(100, 100, 0, 100, 0, 0, 0);
    run("alloc_chain", 400);

    // Promotions climb a group one step per op
    pool = '{9};
    set_knobs(100, 100, 100, 0, 0, 0, 1);
    run("promote_chain", 400);

    // Mixed traffic on a few sets, no faults
    pool = '{1, 2, 3};
    set_knobs(85, 85, 50, 50, 0, 5, 1);
    run("random", 20000);

    // Faults injected into idle rows
    pool = '{4, 6, 7, SETS - 1};
    set_knobs(80, 80, 50, 50, 3, 5, 1);
    run("random_flips", 30000);

    // Reset in mid-traffic, then an op right after the walk
    start_phase();
    pool = '{11, 12};
    set_knobs(90, 90, 50, 50, 0, 0, 1);
    for (int i = 0; i < 300; i++) cycle(1);
    reset_and_init("reset_mid_traffic");
    check_rows("reset_mid_traffic");
    p_rd = 100;
    for (int i = 0; i < 2000; i++) cycle(1);
    check_rows("reset_mid_traffic");
    end_phase("reset_mid_traffic");

    done = 1;
  end

endmodule
