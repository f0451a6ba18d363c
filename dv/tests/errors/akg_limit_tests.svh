// Counter and retire queue limits

// Presets handed to a counter probe
class akg_counter_access;
  int unsigned count;
  int unsigned index;
  bit [31:0] value;
  bit served;
  event request;

  static akg_counter_access partition_counters;
  static akg_counter_access error_counts;

  function new(int unsigned count);
    this.count = count;
  endfunction

  // Load one counter and wait until the probe has done it
  task preset(int unsigned index, bit [31:0] value);
    if (index >= count) begin
      akg_report::fail($sformatf("no counter %0d to preset", index));
      return;
    end
    this.index = index;
    this.value = value;
    served = 0;
    ->request;
    wait (served);
  endtask
endclass

class akg_test_counter_limits extends akg_error_test;
  localparam int KIND_HIT = 0;
  localparam int KIND_MISS = 1;

  function new(akg_env env);
    super.new(env);
    name = "counter_limits";
  endfunction

  task read_reg(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    env.apb.read(addr, data, slverr);
    expect_true(!slverr, $sformatf("%s: APB read of %03h answered PSLVERR", name, addr));
  endtask

  // Let both partition 0 counters wrap through a miss and two hits
  task wrap_counters();
    bit [39:0] addr;
    bit [31:0] hit;
    bit [31:0] miss;
    akg_counter_access counters;
    counters = akg_counter_access::partition_counters;
    if (counters == null) begin
      akg_report::fail($sformatf("%s: no partition counter probe", name));
      return;
    end
    idle(20);
    counters.preset(KIND_HIT, 32'hffff_ffff);
    counters.preset(KIND_MISS, 32'hffff_ffff);
    akg_report::info($sformatf("%s: HIT and MISS of partition 0 preset to ffffffff", name));

    addr = fresh_line(fresh_set());
    repeat (3) read_line(addr);
    idle(20);
    read_reg(AKG_SLC_CNT_HIT_OFFSET(0), hit);
    read_reg(AKG_SLC_CNT_MISS_OFFSET(0), miss);
    expect_true(miss == 32'd0, $sformatf("%s: MISS after one miss from ffffffff reads %08h, not 0", name, miss));
    expect_true(hit == 32'd1, $sformatf("%s: HIT after two hits from ffffffff reads %08h, not 1", name, hit));
    akg_report::info($sformatf("%s: counters wrapped to HIT %0d, MISS %0d", name, hit, miss));
  endtask

  // Let the corrected data error count reach its limit and stay there
  task saturate_error_count();
    bit [39:0] addr;
    bit [31:0] word;
    bit [15:0] count;
    int unsigned set;
    int unsigned bits[$];
    akg_counter_access counts;
    counts = akg_counter_access::error_counts;
    if (counts == null) begin
      akg_report::fail($sformatf("%s: no error count probe", name));
      return;
    end
    counts.preset(`AKG_ERR_DATA_CE, 32'h0000_fffd);
    akg_report::info($sformatf("%s: DATA_CE count preset to fffd", name));

    // Read three lines whose bank 0 rows hold one flipped bit each
    repeat (3) begin
      set = fresh_set();
      addr = fresh_line(set);
      write_line(addr);
      idle(50);
      bits = '{$urandom_range(71)};
      flip_data_rows(set, 0, bits);
      read_line(addr);
    end
    idle(50);
    read_reg(AKG_SLC_ERR_COUNT_OFFSET_OF_CLASS(`AKG_ERR_DATA_CE), word);
    count = 16'(word >> AKG_SLC_ERR_COUNT_SHIFT_OF_CLASS(`AKG_ERR_DATA_CE));
    expect_true(count == 16'hffff, $sformatf("%s: DATA_CE count reads %04h, not ffff", name, count));
    akg_report::info($sformatf("%s: DATA_CE count held at %04h", name, count));
  endtask

  virtual task body();
    wrap_counters();
    saturate_error_count();
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

class akg_test_retire_flood extends akg_error_log_test;
  int unsigned lines = 48;

  function new(akg_env env);
    super.new(env);
    name = "retire_flood";
  endfunction

  virtual task body();
    bit present;
    bit slverr;
    bit [39:0] addrs[$];
    akg_axi_burst reads[$];
    akg_axi_burst b;
    bit [39:0] addr;
    int way;
    int unsigned set;
    int unsigned fetches;
    bit seen;
    log_present(present);
    if (!present) return;

    // Stop the patrol scrubber, which may otherwise retire a broken line before its read does
    env.apb.write(AKG_SLC_SCRUB_CTRL_OFFSET, AKG_SLC_SCRUB_CTRL(0, AKG_SLC_SCRUB_INTERVAL_MIN), slverr);

    // Make clean resident lines with an uncorrectable word in their low half
    for (int unsigned i = 0; i < lines; i++) begin
      resident_line(0, addr, way);
      if (way < 0) continue;
      set = env.set_of(addr);
      flip_word(bank_ram(0), set * env.ways + way, $urandom_range(3), 2, $sformatf("line %010h", addr));
      addrs.push_back(addr);
    end
    akg_report::info($sformatf("%s: %0d clean lines hold a double-bit error", name, addrs.size()));

    // Read them all at once, so retires are raised faster than the tag pipe takes them
    foreach (addrs[i]) begin
      b = line_op(0, addrs[i], i % 16, 0);
      env.scoreboard.expect_read_error(b, addrs[i][39:6], 2'b01);
      reads.push_back(b);
      send(b);
    end
    foreach (reads[i]) env.axi.wait_done(reads[i], 20000);
    foreach (reads[i])
      expect_true(reads[i].done && reads[i].rresp[0] == RESP_SLVERR,
                  $sformatf("%s: read of %010h answered %0d on its bad half", name, addrs[i], reads[i].rresp[0]));
    idle(2000);
    akg_report::info($sformatf("%s: %0d reads answered, retires drained", name, reads.size()));

    // Every line must have left the array and must come back from memory
    fetches = env.mem.fetches.size();
    foreach (addrs[i]) check_line(addrs[i], $sformatf("%s after the retire", name));
    foreach (addrs[i]) begin
      wait_fetch(addrs[i], fetches, seen);
      expect_true(seen, $sformatf("%s: line %010h was not retired", name, addrs[i]));
    end
    env.apb.write(AKG_SLC_SCRUB_CTRL_OFFSET, AKG_SLC_SCRUB_CTRL_RESET, slverr);
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// Return the limit test of the given name, or null
function automatic akg_test akg_create_counter_limit_test(string name, akg_env env);
  akg_test_counter_limits counter_limits;
  akg_test_retire_flood retire_flood;
  case (name)
    "counter_limits": begin counter_limits = new(env); return counter_limits; end
    "retire_flood": begin retire_flood = new(env); return retire_flood; end
    default: return null;
  endcase
endfunction
