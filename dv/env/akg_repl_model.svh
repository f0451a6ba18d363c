// Replacement and outcome model

localparam int AKG_DOP_READ = 0;
localparam int AKG_DOP_WRITE = 1;
localparam int AKG_DOP_EVICT = 2;
localparam int AKG_DOP_WTHRU = 3;
localparam int AKG_DOP_FWD = 4;
localparam int AKG_DOP_FILL = 5;
localparam int AKG_DOP_RESP = 6;

typedef enum int {
  OUT_NONE,
  OUT_HIT,
  OUT_ALLOC,
  OUT_NOALLOC,
  OUT_MERGE,
  OUT_FORWARD,
  OUT_KILLED,
  OUT_REFUSED
} akg_outcome_e;

// One cycle of the tag pipe's commit side, as the commit monitor samples it
typedef struct {
  longint unsigned cycle;
  bit op_enter;
  int unsigned qid;
  bit [33:0] line;
  bit write;
  int unsigned part;
  int unsigned alloc_part;
  bit stash;
  bit [1:0] half_full;
  bit fill_enter;
  int unsigned fill_idx;
  bit t3_err;
  bit cmt_valid;
  int unsigned cmt_qid;
  bit cmt_replay;
  bit cmt_park;
  bit fill_cmt;
  int unsigned fill_cmt_idx;
  bit dop_valid;
  int unsigned dop_kind;
  int unsigned dop_set;
  int unsigned dop_way;
  bit dop_noalloc;
  bit [1:0] dop_resp;
  bit ms_alloc;
  int unsigned ms_alloc_idx;
  bit [33:0] ms_alloc_line;
  int unsigned ms_alloc_way;
  bit ms_alloc_noalloc;
  bit ms_alloc_fetch;
  bit ms_alloc_write;
  bit ms_merge;
  int unsigned ms_merge_idx;
  bit ms_merge_write;
  bit wb_alloc;
  int unsigned wb_alloc_idx;
  bit [33:0] wb_alloc_line;
  bit wb_alloc_wthru;
  bit upd_valid;
  bit upd_promote;
  int unsigned upd_way;
  bit upd_alloc;
  bit m_b_valid;
  int unsigned m_b_id;
  bit [1:0] m_b_resp;
  bit inv_valid;
  int unsigned inv_set;
  int unsigned inv_way;
  bit [33:0] inv_line;
  bit [1:0] inv_cause;
} akg_commit_rec;

// Causes of an invalidation in the commit record
localparam bit [1:0] AKG_INV_MAINT = 2'd0;
localparam bit [1:0] AKG_INV_RETIRE = 2'd1;
localparam bit [1:0] AKG_INV_TAG_LOST = 2'd2;
localparam bit [1:0] AKG_INV_OTHER = 2'd3;

// Operation in the shadow of the tag pipe
typedef struct {
  bit valid;
  bit fill;
  bit cancelled;
  int unsigned qid;
  int unsigned idx;
  bit [33:0] line;
  bit write;
  int unsigned part;
  int unsigned alloc_part;
  bit stash;
  bit full;
  bit t3_err;
} akg_pipe_op;

// Line operation a test expects next, in issue order
typedef struct {
  bit [33:0] line;
  bit write;
  int unsigned alloc_part;
  bit full;
} akg_expected_op;

// Line operation answered SLVERR by the failed-line table
typedef struct {
  bit [33:0] line;
  bit write;
} akg_refused_op;

// Committed front operation with its outcome
typedef struct {
  longint unsigned cycle;
  bit [33:0] line;
  bit write;
  akg_outcome_e outcome;
  int unsigned way;
  int unsigned part;
  bit victim_valid;
  bit victim_written;
} akg_outcome_rec;

class akg_repl_set;
  int unsigned pos[];
  int unsigned counter;
  bit valid[];
  bit rsv[];
  bit [33:0] tag[];

  // 0 clean, 1 dirty, 2 either, after a fill that an older write may have marked
  int unsigned dirty[];

  function new(int unsigned ways);
    pos = new[ways];
    valid = new[ways];
    rsv = new[ways];
    tag = new[ways];
    dirty = new[ways];
    foreach (pos[w]) pos[w] = w % 4;
    counter = 0;
  endfunction

  function void way_order();
    foreach (pos[w]) pos[w] = w % 4;
    counter = 0;
  endfunction
endclass

typedef struct {
  bit active;
  bit [33:0] line;
  int unsigned set;
  int unsigned way;
  bit noalloc;
  bit has_write;
  bit has_read;
  bit merged_read;
  int unsigned targets;
} akg_model_mshr;

typedef struct {
  bit active;
  bit [33:0] line;
  bit wthru;
  int unsigned errors;
} akg_model_wbuf;

class akg_repl_model;
  static akg_repl_model current;

  int unsigned ways;
  int unsigned sets;
  int unsigned groups;
  int unsigned parts;
  bit [3:0] gmask[];

  // Predict every outcome exactly (one request at a time) or follow the observed outcome class
  bit strict = 0;
  akg_expected_op expected[$];

  akg_repl_set state[int unsigned];
  akg_model_mshr mshr[];
  akg_model_wbuf wbuf[];
  akg_pipe_op pipe[5];

  // Sets whose state a test corrupted, where the next op must see a state error
  bit corrupt[int unsigned];

  // Failed-line table, fed from memory's answers to evictions
  akg_mem_model mem;
  bit flt_valid[4];
  bit [33:0] flt_line[4];
  bit flt_overflow = 0;
  bit [33:0] flt_drop_line = 0;
  int unsigned eviction_refusals[bit [33:0]];
  longint unsigned eviction_freed[bit [33:0]];
  int unsigned writes_seen = 0;
  int unsigned write_errors_seen = 0;
  akg_refused_op refused[$];

  // Counts
  longint unsigned commits = 0;
  longint unsigned replays = 0;
  longint unsigned parks = 0;
  longint unsigned fills = 0;
  longint unsigned hits = 0;
  longint unsigned misses = 0;
  longint unsigned checked = 0;
  longint unsigned state_errors = 0;
  longint unsigned late_releases = 0;
  longint unsigned allocations = 0;
  longint unsigned no_allocations = 0;
  longint unsigned evictions = 0;
  longint unsigned error_fills = 0;
  longint unsigned merges = 0;
  longint unsigned failed_lines = 0;
  longint unsigned dropped_lines = 0;
  longint unsigned refusals = 0;
  longint unsigned cycles = 0;
  longint unsigned maint_write_backs = 0;

  // Maintenance command the test has started, with the ways and lines its steps may act on
  int unsigned maint_op = AKG_SLC_MAINT_OP_NONE;
  bit maint_way[];
  bit maint_range = 0;
  bit [33:0] maint_first = 0;
  longint unsigned maint_lines = 0;
  int maint_set = -1;

  // Dirty lines that invalidate steps dropped, for the test to give memory's copy, and the
  // scoreboard that is offered that copy at once
  bit [33:0] dropped_dirty[$];
  akg_scoreboard scoreboard;
  longint unsigned step_invalidations = 0;
  longint unsigned other_invalidations = 0;

  // Outcome log for measurements, kept only while enabled
  bit keep_log = 0;
  akg_outcome_rec log[$];

  // Gap in cycles between a hit and a victim choice in the same set, for the corner-case cover
  longint unsigned last_hit_cycle[int unsigned];
  longint unsigned last_fill_cycle[int unsigned];
  int unsigned hit_then_alloc_gap[$];

  function new(int unsigned ways, int unsigned sets, int unsigned mshrs, int unsigned wbufs, int unsigned parts);
    this.ways = ways;
    this.sets = sets;
    this.parts = parts;
    groups = ways / 4;
    gmask = new[parts];
    foreach (gmask[p]) gmask[p] = 4'((1 << groups) - 1);
    mshr = new[mshrs];
    wbuf = new[wbufs];
    maint_way = new[ways];
    current = this;
  endfunction

  // Forget everything after a reset of the slice
  function void reset();
    state.delete();
    foreach (mshr[i]) mshr[i].active = 0;
    foreach (wbuf[i]) wbuf[i].active = 0;
    foreach (pipe[i]) pipe[i].valid = 0;
    foreach (gmask[p]) gmask[p] = 4'((1 << groups) - 1);
    expected.delete();
    corrupt.delete();
    foreach (flt_valid[i]) flt_valid[i] = 0;
    flt_overflow = 0;
    flt_drop_line = 0;
    eviction_refusals.delete();
    eviction_freed.delete();
    refused.delete();
    maint_op = AKG_SLC_MAINT_OP_NONE;
    if (mem != null) begin
      writes_seen = mem.writes.size();
      write_errors_seen = mem.write_errors.size();
    end
  endfunction

  function int failed_entry(bit [33:0] line);
    foreach (flt_valid[i]) if (flt_valid[i] && flt_line[i] == line) return i;
    return -1;
  endfunction

  function bit flt_empty();
    foreach (flt_valid[i]) if (flt_valid[i]) return 0;
    return !flt_overflow;
  endfunction

  // Apply a write of FLT_CLEAR once it has completed
  function void flt_clear(bit [3:0] entries, bit overflow);
    foreach (flt_valid[i]) if (entries[i]) flt_valid[i] = 0;
    if (overflow) begin
      flt_overflow = 0;
      flt_drop_line = 0;
    end
  endfunction

  // Put a line in the lowest free entry, or drop it and keep the first line dropped
  local function void enter_failed(bit [33:0] line);
    foreach (flt_valid[i]) begin
      if (!flt_valid[i]) begin
        flt_valid[i] = 1;
        flt_line[i] = line;
        failed_lines++;
        akg_report::debug($sformatf("replacement model: line %09h enters failed-line entry %0d", line, i));
        return;
      end
    end
    dropped_lines++;
    akg_report::debug($sformatf("replacement model: line %09h dropped from the full failed-line table", line));
    if (!flt_overflow) begin
      flt_overflow = 1;
      flt_drop_line = line;
    end
  endfunction

  // Follow memory's answers in order and take an eviction's second refusal as a failed line.
  // Memory records an answer at the clock edge after the handshake, so a line enters here a
  // cycle after its write-back entry frees.
  local function void follow_write_backs();
    akg_mem_event_t event_;
    bit refusal;
    if (mem == null) return;
    forever begin
      if (write_errors_seen < mem.write_errors.size() &&
          (writes_seen >= mem.writes.size() || mem.write_errors[write_errors_seen].cycle <= mem.writes[writes_seen].cycle)) begin
        event_ = mem.write_errors[write_errors_seen++];
        refusal = 1;
      end else if (writes_seen < mem.writes.size()) begin
        event_ = mem.writes[writes_seen++];
        refusal = 0;
      end else break;

      // Skip write-throughs, which carry partial strobes or come from no eviction
      if (event_.strb != '1 || !eviction_refusals.exists(event_.line)) continue;
      if (!refusal) eviction_refusals.delete(event_.line);
      else if (eviction_refusals[event_.line] == 0) eviction_refusals[event_.line] = 1;
      else begin
        eviction_refusals.delete(event_.line);
        enter_failed(event_.line);
      end
    end
  endfunction

  function void set_mask(int unsigned part, bit [3:0] mask);
    gmask[part] = mask & 4'((1 << groups) - 1);
  endfunction

  function akg_repl_set set_state(int unsigned set);
    if (!state.exists(set)) state[set] = new(ways);
    return state[set];
  endfunction

  function int unsigned set_of(bit [33:0] line);
    return int'(line % sets);
  endfunction

  // Nothing is left in flight in the model
  function bit quiet();
    foreach (mshr[i]) if (mshr[i].active) return 0;
    foreach (wbuf[i]) if (wbuf[i].active) return 0;
    foreach (pipe[i]) if (pipe[i].valid) return 0;
    return 1;
  endfunction

  function int lookup(bit [33:0] line);
    akg_repl_set s;
    s = set_state(set_of(line));
    foreach (s.pos[w]) if (s.valid[w] && !s.rsv[w] && s.tag[w] == line) return w;
    return -1;
  endfunction

  function int unsigned bottom(akg_repl_set s, int unsigned group);
    for (int unsigned i = 0; i < 4; i++) if (s.pos[4*group+i] == 0) return 4 * group + i;
    return 4 * group;
  endfunction

  // Pick the bottom way of the first permitted group with a free bottom, from the counter on
  function int victim(int unsigned set, bit [3:0] mask, output int unsigned group);
    akg_repl_set s;
    int unsigned g;
    s = set_state(set);
    group = 0;
    for (int unsigned i = 0; i < groups; i++) begin
      g = (s.counter + i) % groups;
      if (mask[g] && !s.rsv[bottom(s, g)]) begin
        group = g;
        return int'(bottom(s, g));
      end
    end
    return -1;
  endfunction

  function void promote(akg_repl_set s, int unsigned way);
    int unsigned p;
    p = s.pos[way];
    if (p == 3) return;
    for (int unsigned i = 0; i < 4; i++) begin
      int unsigned other;
      other = 4 * (way / 4) + i;
      if (s.pos[other] == p + 1) begin
        s.pos[other] = p;
        s.pos[way] = p + 1;
        return;
      end
    end
  endfunction

  function int mshr_of(bit [33:0] line);
    foreach (mshr[i]) if (mshr[i].active && mshr[i].line == line) return i;
    return -1;
  endfunction

  function bit evicted_line(bit [33:0] line);
    foreach (wbuf[i]) if (wbuf[i].active && !wbuf[i].wthru && wbuf[i].line == line) return 1;
    return 0;
  endfunction

  // An op whose write-back CAM lookup at T1 still found the entry may forward from it, although
  // memory's B freed the entry before the op reached T4. The entry may still match in the cycle
  // after the B handshake.
  function bit evicted_at_t1(bit [33:0] line, longint unsigned cycle);
    if (evicted_line(line)) return 1;
    return eviction_freed.exists(line) && cycle - eviction_freed[line] <= 4;
  endfunction

  local function void fail(akg_commit_rec r, string text);
    akg_report::fail($sformatf("replacement model, cycle %0d: %s", r.cycle, text));
  endfunction

  local function void check(bit condition, akg_commit_rec r, string text);
    checked++;
    if (condition) akg_report::pass();
    else fail(r, text);
  endfunction

  static function void observe_reset();
    if (current != null) current.reset();
  endfunction

  static function void observe(akg_commit_rec r);
    if (current != null) current.step(r);
  endfunction

  // Take a maintenance command before its MAINT_CMD write. A partition command covers the groups
  // in the partition's mask as the model holds it then.
  function void maint_begin(int unsigned op, int unsigned scope, int unsigned part, bit [33:0] first,
                            longint unsigned lines, int unsigned set = 0, int unsigned way = 0);
    maint_op = op;
    maint_range = scope == AKG_SLC_MAINT_SCOPE_RANGE;
    maint_first = first;
    maint_lines = lines;
    maint_set = scope == AKG_SLC_MAINT_SCOPE_SETWAY ? int'(set) : -1;
    foreach (maint_way[w])
      case (scope)
        AKG_SLC_MAINT_SCOPE_SETWAY: maint_way[w] = w == way;
        AKG_SLC_MAINT_SCOPE_PART: maint_way[w] = gmask[part][w / 4];
        default: maint_way[w] = 1;
      endcase
    akg_report::debug($sformatf("replacement model: maintenance command %0d of scope %0d starts", op, scope));
  endfunction

  function bit maint_covers(int unsigned set, int unsigned way, bit [33:0] line);
    if (maint_op == AKG_SLC_MAINT_OP_NONE || way >= ways || !maint_way[way]) return 0;
    if (maint_set >= 0 && set != maint_set) return 0;
    return !maint_range || (line >= maint_first && line - maint_first < maint_lines);
  endfunction

  // End the command. Its steps' invalidations were applied as the commit monitor saw them.
  function void maint_end();
    akg_report::debug($sformatf("replacement model: maintenance command %0d ends, %0d ways invalidated by steps so far",
                                maint_op, step_invalidations));
    maint_op = AKG_SLC_MAINT_OP_NONE;
  endfunction

  // Follow a tag write that leaves a valid way invalid, in the cycle it commits. A step that
  // wrote the line back in this cycle has already freed the way in system_write_back.
  local function void apply_invalidation(akg_commit_rec r);
    akg_repl_set s;
    int unsigned way;
    bit written_back;
    string what;
    way = r.inv_way;
    what = $sformatf("invalidation of line %09h in set %0d way %0d, cause %0d", r.inv_line, r.inv_set, way,
                     r.inv_cause);
    if (way >= ways || r.inv_set >= sets) begin
      fail(r, $sformatf("%s, outside the build", what));
      return;
    end
    s = set_state(r.inv_set);
    written_back = r.dop_valid && r.dop_kind == AKG_DOP_EVICT && r.wb_alloc && r.dop_set == r.inv_set &&
                   r.dop_way == way;
    if (r.inv_cause == AKG_INV_MAINT) begin
      step_invalidations++;
      check(maint_op == AKG_SLC_MAINT_OP_INVALIDATE || maint_op == AKG_SLC_MAINT_OP_CLEAN_INVALIDATE, r,
            $sformatf("%s while no invalidating command runs", what));
      check(set_of(r.inv_line) == r.inv_set && maint_covers(r.inv_set, way, r.inv_line), r,
            $sformatf("%s, outside the command's ways and lines", what));
      if (strict && !written_back)
        check(s.valid[way] && !s.rsv[way] && s.tag[way] == r.inv_line, r,
              $sformatf("%s, where the model holds valid %0d reserved %0d line %09h", what, s.valid[way], s.rsv[way],
                        s.tag[way]));
      if (!written_back && maint_op == AKG_SLC_MAINT_OP_INVALIDATE && s.valid[way] && s.tag[way] == r.inv_line &&
          s.dirty[way] != 0) begin
        dropped_dirty.push_back(r.inv_line);
        if (scoreboard != null) scoreboard.offer_memory_copy(r.inv_line);
      end
    end else other_invalidations++;

    // A lost tag gives only its set, and a retire acts only on the line it names
    if (r.inv_cause == AKG_INV_RETIRE && strict && !written_back)
      check(s.valid[way] && s.tag[way] == r.inv_line, r,
            $sformatf("%s, where the model holds valid %0d line %09h", what, s.valid[way], s.tag[way]));
    s.valid[way] = 0;
    s.dirty[way] = 0;
  endfunction

  // Advance the pipe shadow by one cycle and check what commits at T4
  function void step(akg_commit_rec r);
    akg_pipe_op entering;
    cycles++;
    for (int k = 4; k > 0; k--) pipe[k] = pipe[k-1];
    entering = '{default: 0};
    if (r.op_enter) begin
      entering.valid = 1;
      entering.qid = r.qid;
      entering.line = r.line;
      entering.write = r.write;
      entering.part = r.part;
      entering.alloc_part = r.alloc_part;
      entering.stash = r.stash;
      entering.full = r.write && r.half_full == 2'b11;
    end else if (r.fill_enter) begin
      entering.valid = 1;
      entering.fill = 1;
      entering.idx = r.fill_idx;
    end
    if (r.op_enter && r.fill_enter) fail(r, "a front op and a fill entered T0 together");
    pipe[0] = entering;
    if (r.t3_err) pipe[3].t3_err = 1;

    // Free write-back entries on memory's answers
    if (r.m_b_valid && r.m_b_id < wbuf.size() && wbuf[r.m_b_id].active) begin
      if (wbuf[r.m_b_id].wthru || r.m_b_resp == 2'b00 || wbuf[r.m_b_id].errors != 0) begin
        wbuf[r.m_b_id].active = 0;
        if (!wbuf[r.m_b_id].wthru) eviction_freed[wbuf[r.m_b_id].line] = r.cycle;
      end else wbuf[r.m_b_id].errors++;
    end

    follow_write_backs();

    if (r.cmt_valid) front_commit(r, pipe[4]);
    else if (r.fill_cmt) fill_commit(r, pipe[4]);
    else if (pipe[4].valid && !pipe[4].cancelled)
      fail(r, $sformatf("%s left T4 without a commit report", pipe[4].fill ? "fill" : "front op"));
    else if (r.dop_valid && r.dop_kind == AKG_DOP_EVICT && r.wb_alloc && !r.wb_alloc_wthru) system_write_back(r);
    else if (r.dop_valid || r.ms_alloc || r.ms_merge || r.wb_alloc || r.upd_valid)
      fail(r, "T4 updates in a cycle without a commit");
    if (r.inv_valid) apply_invalidation(r);

    // A replay cancels every younger front op, including the one entering T0 now
    if (r.cmt_valid && r.cmt_replay)
      for (int k = 0; k < 4; k++) if (pipe[k].valid && !pipe[k].fill) pipe[k].cancelled = 1;
    pipe[4].valid = 0;
  endfunction

  local function void apply_state_error(akg_commit_rec r, akg_pipe_op op, int unsigned set);
    akg_repl_set s;
    s = set_state(set);
    if (op.t3_err) begin
      state_errors++;
      check(corrupt.exists(set), r, $sformatf("state error reported in set %0d, whose state no test disturbed", set));
      s.way_order();
      corrupt.delete(set);
    end else if (corrupt.exists(set)) begin
      fail(r, $sformatf("op in set %0d committed over corrupted replacement state without a state error", set));
      s.way_order();
      corrupt.delete(set);
    end
  endfunction

  local function void front_commit(akg_commit_rec r, akg_pipe_op op);
    akg_repl_set s;
    akg_expected_op exp;
    akg_outcome_e outcome;
    int unsigned set;
    int unsigned group;
    int hit_way;
    int victim_way;
    int entry;
    bit victim_valid;
    bit victim_written;
    string what;
    victim_valid = 0;
    victim_written = 0;
    if (!op.valid || op.fill || op.cancelled || op.qid != r.cmt_qid) begin
      fail(r, $sformatf("commit report for issue entry %0d does not match the op that entered T0 four cycles earlier",
                        r.cmt_qid));
      return;
    end
    if (r.cmt_replay) begin
      replays++;
      if (r.cmt_park) parks++;
      if (r.dop_valid || r.ms_alloc || r.ms_merge || r.wb_alloc || (r.upd_valid && (r.upd_promote || r.upd_alloc)))
        fail(r, $sformatf("replayed op on line %09h updated state", op.line));
      return;
    end
    commits++;
    set = set_of(op.line);
    s = set_state(set);
    what = $sformatf("%s of line %09h (set %0d, partition %0d allocating in %0d)", op.write ? "write" : "read",
                     op.line, set, op.part, op.alloc_part);

    // Compare with the op the test sent
    if (strict) begin
      if (expected.size() == 0) fail(r, $sformatf("%s committed, but no op was expected", what));
      else begin
        exp = expected.pop_front();
        check(exp.line == op.line && exp.write == op.write && exp.alloc_part == op.alloc_part && exp.full == op.full,
              r, $sformatf("%s%s committed, expected %s of line %09h allocating in %0d%s", what,
                           op.full ? " (whole line)" : "", exp.write ? "write" : "read", exp.line, exp.alloc_part,
                           exp.full ? " (whole line)" : ""));
      end
    end

    // Refuse an op on a failed line, and every miss while the table has overflowed
    hit_way = lookup(op.line);
    if (failed_entry(op.line) >= 0 || (flt_overflow && hit_way < 0)) begin
      refuse(r, op, what, failed_entry(op.line));
      return;
    end

    apply_state_error(r, op, set);
    victim_way = victim(set, gmask[op.alloc_part], group);
    entry = mshr_of(op.line);

    // Decide the outcome to check. A miss takes the class it shows, allocation or none, so that a
    // wrong decision is reported once and the model then follows the slice.
    if (hit_way >= 0) outcome = OUT_HIT;
    else if (r.ms_merge) outcome = OUT_MERGE;
    else if (r.dop_valid && r.dop_kind == AKG_DOP_FWD) outcome = OUT_FORWARD;
    else if (r.ms_alloc && !r.ms_alloc_noalloc) outcome = OUT_ALLOC;
    else if ((r.ms_alloc && r.ms_alloc_noalloc) || (r.wb_alloc && r.wb_alloc_wthru)) outcome = OUT_NOALLOC;
    else if (strict) outcome = victim_way >= 0 ? OUT_ALLOC : OUT_NOALLOC;
    else outcome = OUT_KILLED;

    case (outcome)
      OUT_HIT: begin
        hits++;
        check(r.dop_valid && r.dop_kind == (op.write ? AKG_DOP_WRITE : AKG_DOP_READ) && r.dop_set == set &&
              r.dop_way == hit_way && !r.ms_alloc && !r.ms_merge && !r.wb_alloc, r,
              $sformatf("%s should hit way %0d: data op %0d kind %0d way %0d, MSHR alloc %0d merge %0d, write-back %0d",
                        what, hit_way, r.dop_valid, r.dop_kind, r.dop_way, r.ms_alloc, r.ms_merge, r.wb_alloc));
        check(r.upd_valid && r.upd_promote && r.upd_way == hit_way && !r.upd_alloc, r,
              $sformatf("%s hit way %0d: state update valid %0d promote %0d way %0d alloc %0d", what, hit_way,
                        r.upd_valid, r.upd_promote, r.upd_way, r.upd_alloc));
        promote(s, hit_way);
        if (op.write) s.dirty[hit_way] = 1;
        last_hit_cycle[set] = r.cycle;
      end
      OUT_MERGE: begin
        misses++;
        merges++;
        check(entry >= 0 && r.ms_merge_idx == entry && r.ms_merge_write == op.write && !r.ms_alloc && !r.wb_alloc
              && !r.dop_valid, r, $sformatf("%s merged into MSHR %0d, the model holds the line in MSHR %0d", what,
                                            r.ms_merge_idx, entry));
        if (entry >= 0) begin
          check(!(op.write && mshr[entry].has_read), r, $sformatf("%s merged behind a read target", what));
          if (op.write) mshr[entry].has_write = 1;
          else begin
            mshr[entry].has_read = 1;
            mshr[entry].merged_read = 1;
          end
          mshr[entry].targets++;
          check(mshr[entry].targets <= 4, r, $sformatf("%s made a fifth target", what));
        end
      end
      OUT_FORWARD: begin
        misses++;
        check(!op.write && evicted_at_t1(op.line, r.cycle) && entry < 0 && !r.ms_alloc && !r.wb_alloc, r,
              $sformatf("%s forwarded, but the model has no eviction of it in the write-back buffer", what));
      end
      OUT_ALLOC: begin
        misses++;
        allocations++;
        check(entry < 0, r, $sformatf("%s allocated although MSHR %0d holds the line", what, entry));
        check(victim_way >= 0 && r.ms_alloc && !r.ms_alloc_noalloc && r.ms_alloc_line == op.line &&
              r.ms_alloc_way == victim_way && r.ms_alloc_fetch == !op.full && r.ms_alloc_write == op.write, r,
              $sformatf("%s should allocate way %0d: MSHR alloc %0d noalloc %0d line %09h way %0d fetch %0d write %0d (last fill in the set %0d cycles before)",
                        what, victim_way, r.ms_alloc, r.ms_alloc_noalloc, r.ms_alloc_line, r.ms_alloc_way,
                        r.ms_alloc_fetch, r.ms_alloc_write,
                        last_fill_cycle.exists(set) ? r.cycle - last_fill_cycle[set] : 0));
        check(r.upd_valid && r.upd_alloc && !r.upd_promote, r,
              $sformatf("%s allocated: state update valid %0d alloc %0d promote %0d", what, r.upd_valid,
                        r.upd_alloc, r.upd_promote));
        if (victim_way >= 0 && r.ms_alloc && r.ms_alloc_way != victim_way && last_fill_cycle.exists(set) &&
            r.cycle - last_fill_cycle[set] <= 3)
          late_releases++;

        // Follow the observed victim after a mismatch, so that one wrong choice is reported once
        if (r.ms_alloc && !r.ms_alloc_noalloc && r.ms_alloc_way < ways) begin
          victim_way = r.ms_alloc_way;
          group = r.ms_alloc_way / 4;
        end
        if (victim_way >= 0) begin
          int unsigned v;
          v = victim_way;
          if (last_hit_cycle.exists(set)) hit_then_alloc_gap.push_back(int'(r.cycle - last_hit_cycle[set]));

          // A dirty victim goes to the write-back buffer
          if (s.valid[v] && s.dirty[v] != 0) begin
            if (s.dirty[v] == 1 || r.wb_alloc)
              check(r.wb_alloc && !r.wb_alloc_wthru && r.wb_alloc_line == s.tag[v] && r.dop_valid &&
                    r.dop_kind == AKG_DOP_EVICT && r.dop_way == v && r.dop_set == set, r,
                    $sformatf("%s should evict dirty line %09h from way %0d: write-back %0d line %09h, data op %0d kind %0d way %0d",
                              what, s.tag[v], v, r.wb_alloc, r.wb_alloc_line, r.dop_valid, r.dop_kind, r.dop_way));
          end else
            check(!r.wb_alloc && !r.dop_valid, r,
                  $sformatf("%s evicted the clean or empty way %0d (write-back %0d, data op %0d kind %0d)", what, v,
                            r.wb_alloc, r.dop_valid, r.dop_kind));
          victim_valid = s.valid[v];
          victim_written = r.wb_alloc && !r.wb_alloc_wthru;
          if (r.wb_alloc && r.wb_alloc_idx < wbuf.size()) begin
            wbuf[r.wb_alloc_idx] = '{active: 1, line: r.wb_alloc_line, wthru: 0, errors: 0};
            eviction_refusals[r.wb_alloc_line] = 0;
            evictions++;
          end
          s.rsv[v] = 1;
          s.valid[v] = 0;
          s.dirty[v] = 0;
          s.counter = (group + 1) % groups;
        end
        if (r.ms_alloc && r.ms_alloc_idx < mshr.size()) begin
          check(!mshr[r.ms_alloc_idx].active, r, $sformatf("%s took MSHR %0d, which is still active", what,
                                                           r.ms_alloc_idx));
          mshr[r.ms_alloc_idx] = '{active: 1, line: op.line, set: set, way: r.ms_alloc_way, noalloc: 0,
                                   has_write: op.write, has_read: !op.write, merged_read: 0, targets: 1};
        end
      end
      OUT_NOALLOC: begin
        misses++;
        no_allocations++;
        if (victim_way >= 0 && last_fill_cycle.exists(set) && r.cycle - last_fill_cycle[set] <= 3) late_releases++;
        check(victim_way < 0 && entry < 0 && !r.upd_alloc, r,
              $sformatf("%s was served without allocation, but the model selects way %0d (MSHR %0d, last fill in the set %0d cycles before)",
                        what, victim_way, entry, last_fill_cycle.exists(set) ? r.cycle - last_fill_cycle[set] : 0));
        if (op.write) begin
          check(r.wb_alloc && r.wb_alloc_wthru && r.wb_alloc_line == op.line && r.dop_valid &&
                r.dop_kind == AKG_DOP_WTHRU && !r.ms_alloc, r,
                $sformatf("%s should be written through: write-back %0d through %0d line %09h, data op %0d kind %0d, MSHR %0d",
                          what, r.wb_alloc, r.wb_alloc_wthru, r.wb_alloc_line, r.dop_valid, r.dop_kind, r.ms_alloc));
          if (r.wb_alloc && r.wb_alloc_idx < wbuf.size())
            wbuf[r.wb_alloc_idx] = '{active: 1, line: op.line, wthru: 1, errors: 0};
        end else begin
          check(r.ms_alloc && r.ms_alloc_noalloc && r.ms_alloc_line == op.line && r.ms_alloc_fetch && !r.wb_alloc &&
                !r.dop_valid, r,
                $sformatf("%s should be fetched without allocation: MSHR %0d noalloc %0d line %09h, write-back %0d, data op %0d",
                          what, r.ms_alloc, r.ms_alloc_noalloc, r.ms_alloc_line, r.wb_alloc, r.dop_valid));
          if (r.ms_alloc && r.ms_alloc_idx < mshr.size())
            mshr[r.ms_alloc_idx] = '{active: 1, line: op.line, set: set, way: 0, noalloc: 1, has_write: 0,
                                     has_read: 1, merged_read: 0, targets: 1};
        end
      end
      default: begin
        check(!strict, r, $sformatf("%s committed with no outcome", what));
      end
    endcase
    if (keep_log)
      log.push_back('{cycle: r.cycle, line: op.line, write: op.write, outcome: outcome,
                      way: hit_way >= 0 ? hit_way : victim_way, part: op.part, victim_valid: victim_valid,
                      victim_written: victim_written});
  endfunction

  // Follow a maintenance step that writes a line back. Clean leaves the line valid and clean,
  // clean and invalidate frees the way, and neither touches the replacement state.
  local function void system_write_back(akg_commit_rec r);
    akg_repl_set s;
    int unsigned set;
    int unsigned way;
    string what;
    set = r.dop_set;
    way = r.dop_way;
    s = set_state(set);
    what = $sformatf("step write-back of line %09h from set %0d way %0d", r.wb_alloc_line, set, way);
    if (maint_op == AKG_SLC_MAINT_OP_NONE) begin
      fail(r, $sformatf("%s while no maintenance command runs", what));
      return;
    end
    maint_write_backs++;
    check(maint_op != AKG_SLC_MAINT_OP_INVALIDATE, r, $sformatf("%s by an invalidate command", what));
    check(way < ways && set == set_of(r.wb_alloc_line) && maint_covers(set, way, r.wb_alloc_line), r,
          $sformatf("%s, outside the command's ways and lines", what));
    if (way >= ways) return;
    check(s.valid[way] && !s.rsv[way] && s.tag[way] == r.wb_alloc_line && s.dirty[way] != 0, r,
          $sformatf("%s, where the model holds valid %0d reserved %0d dirty %0d line %09h", what, s.valid[way],
                    s.rsv[way], s.dirty[way], s.tag[way]));
    check(!r.ms_alloc && !r.ms_merge && !(r.upd_valid && (r.upd_promote || r.upd_alloc)), r,
          $sformatf("%s with MSHR alloc %0d merge %0d, state update valid %0d promote %0d alloc %0d", what,
                    r.ms_alloc, r.ms_merge, r.upd_valid, r.upd_promote, r.upd_alloc));
    if (r.wb_alloc_idx < wbuf.size()) begin
      check(!wbuf[r.wb_alloc_idx].active, r, $sformatf("%s took write-back entry %0d, which is still active", what,
                                                       r.wb_alloc_idx));
      wbuf[r.wb_alloc_idx] = '{active: 1, line: r.wb_alloc_line, wthru: 0, errors: 0};
      eviction_refusals[r.wb_alloc_line] = 0;
    end
    s.dirty[way] = 0;
    if (maint_op != AKG_SLC_MAINT_OP_CLEAN) s.valid[way] = 0;
  endfunction

  local function void refuse(akg_commit_rec r, akg_pipe_op op, string what, int entry);
    refusals++;
    check(r.dop_valid && r.dop_kind == AKG_DOP_RESP && r.dop_resp == RESP_SLVERR && !r.ms_alloc && !r.ms_merge &&
          !r.wb_alloc && !(r.upd_valid && (r.upd_promote || r.upd_alloc)), r,
          $sformatf("%s should be answered SLVERR (%s): data op %0d kind %0d resp %0d, MSHR alloc %0d merge %0d, write-back %0d, state update %0d promote %0d alloc %0d",
                    what, entry >= 0 ? $sformatf("failed-line entry %0d", entry) : "failed-line overflow",
                    r.dop_valid, r.dop_kind, r.dop_resp, r.ms_alloc, r.ms_merge, r.wb_alloc, r.upd_valid,
                    r.upd_promote, r.upd_alloc));
    refused.push_back('{op.line, op.write});
    if (keep_log)
      log.push_back('{cycle: r.cycle, line: op.line, write: op.write, outcome: OUT_REFUSED, way: 0, part: op.part,
                      victim_valid: 0, victim_written: 0});
  endfunction

  local function void fill_commit(akg_commit_rec r, akg_pipe_op op);
    akg_repl_set s;
    akg_model_mshr m;
    bit promoted;
    if (!op.valid || !op.fill || op.idx != r.fill_cmt_idx) begin
      fail(r, $sformatf("fill commit of MSHR %0d does not match the op that entered T0 four cycles earlier",
                        r.fill_cmt_idx));
      return;
    end
    fills++;
    if (r.fill_cmt_idx >= mshr.size() || !mshr[r.fill_cmt_idx].active) begin
      fail(r, $sformatf("fill of MSHR %0d, which the model holds as free", r.fill_cmt_idx));
      return;
    end
    m = mshr[r.fill_cmt_idx];
    mshr[r.fill_cmt_idx].active = 0;
    s = set_state(m.set);
    apply_state_error(r, op, m.set);
    check(r.dop_valid && r.dop_kind == AKG_DOP_FILL && r.dop_noalloc == m.noalloc && r.dop_set == m.set &&
          (m.noalloc || r.dop_way == m.way) && !r.ms_alloc && !r.ms_merge && !r.wb_alloc, r,
          $sformatf("fill of MSHR %0d (line %09h, way %0d%s): data op %0d kind %0d set %0d way %0d noalloc %0d",
                    r.fill_cmt_idx, m.line, m.way, m.noalloc ? ", no allocation" : "", r.dop_valid, r.dop_kind,
                    r.dop_set, r.dop_way, r.dop_noalloc));
    if (m.noalloc) begin
      check(!(r.upd_valid && (r.upd_promote || r.upd_alloc)), r,
            $sformatf("fill of line %09h without allocation updated the replacement state", m.line));
      return;
    end
    s.rsv[m.way] = 0;
    last_fill_cycle[m.set] = r.cycle;
    promoted = m.merged_read && r.dop_resp == 2'b00;
    check((r.upd_valid && r.upd_promote) == promoted && !(r.upd_valid && r.upd_alloc) &&
          (!promoted || r.upd_way == m.way), r,
          $sformatf("fill of line %09h into way %0d%s: state update valid %0d promote %0d way %0d", m.line, m.way,
                    promoted ? " after a merged read should promote it" : " should not promote it", r.upd_valid,
                    r.upd_promote, r.upd_way));
    if (r.dop_resp != 2'b00) begin
      error_fills++;
      s.valid[m.way] = 0;
      s.dirty[m.way] = 0;
      return;
    end
    s.valid[m.way] = 1;
    s.tag[m.way] = m.line;
    s.dirty[m.way] = m.has_write ? 1 : (strict ? 0 : 2);
    if (promoted) promote(s, m.way);
  endfunction

  // Position of each way of a set, for reports
  function string describe_set(int unsigned set);
    akg_repl_set s;
    string text;
    s = set_state(set);
    text = $sformatf("set %0d counter %0d positions", set, s.counter);
    foreach (s.pos[w]) text = {text, $sformatf(" %0d", s.pos[w])};
    return text;
  endfunction
endclass
