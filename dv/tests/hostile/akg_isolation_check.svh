// Partition isolation check

// Follows every way that holds a line of the guarded partition, from the commit records. Such a
// line may leave its way only through an allocating miss of the guarded partition, a maintenance
// command that covers it, or a retire. Lines that entered before the check was armed (after a
// reset, while every mask still held every group) are not followed.
class akg_isolation_check extends akg_commit_listener;
  string name = "isolation";
  int unsigned sets;
  int unsigned ways;
  int unsigned guarded;
  bit armed = 0;

  // Issue queue entries as they last entered T0
  bit [33:0] entry_line[int unsigned];
  int unsigned entry_part[int unsigned];
  int unsigned entry_alloc[int unsigned];

  // Guarded lines by way, keyed set * ways + way
  bit [33:0] resident[int unsigned];

  bit working[bit [33:0]];

  // Last accepted maintenance command
  bit command_valid = 0;
  int unsigned command_op;
  int unsigned command_scope;
  bit [33:0] command_first;
  longint unsigned command_lines;
  int unsigned command_set;
  int unsigned command_way;
  bit [3:0] command_mask;

  longint unsigned working_ops = 0;
  longint unsigned working_hits = 0;
  longint unsigned guarded_allocations = 0;
  longint unsigned own_evictions = 0;
  longint unsigned maintenance_drops = 0;
  longint unsigned retires = 0;
  longint unsigned violations = 0;
  longint unsigned commits[4];

  function new(int unsigned sets, int unsigned ways, int unsigned guarded);
    this.sets = sets;
    this.ways = ways;
    this.guarded = guarded;
    foreach (commits[p]) commits[p] = 0;
  endfunction

  virtual function void reset();
    entry_line.delete();
    entry_part.delete();
    entry_alloc.delete();
    resident.delete();
    command_valid = 0;
    armed = 0;
  endfunction

  // Take a maintenance command just before its MAINT_CMD write
  function void command(int unsigned op, int unsigned scope, bit [33:0] first, longint unsigned lines,
                        int unsigned set, int unsigned way, bit [3:0] mask);
    command_valid = 1;
    command_op = op;
    command_scope = scope;
    command_first = first;
    command_lines = lines;
    command_set = set;
    command_way = way;
    command_mask = mask;
  endfunction

  function bit command_covers(int unsigned set, int unsigned way, bit [33:0] line);
    if (!command_valid) return 0;
    if (command_op != AKG_SLC_MAINT_OP_INVALIDATE && command_op != AKG_SLC_MAINT_OP_CLEAN_INVALIDATE) return 0;
    case (command_scope)
      AKG_SLC_MAINT_SCOPE_RANGE: return line >= command_first && line - command_first < command_lines;
      AKG_SLC_MAINT_SCOPE_SETWAY: return set == command_set && way == command_way;
      AKG_SLC_MAINT_SCOPE_PART: return command_mask[way/4];
      default: return 0;
    endcase
  endfunction

  virtual function void commit(akg_commit_rec r);
    if (r.inv_valid) invalidated(r.cycle, r.inv_set, r.inv_way, r.inv_line, r.inv_cause);
    if (r.cmt_valid && !r.cmt_replay) front_commit(r);
    if (r.op_enter) begin
      entry_line[r.qid] = r.line;
      entry_part[r.qid] = r.part;
      entry_alloc[r.qid] = r.alloc_part;
    end
  endfunction

  local function void front_commit(akg_commit_rec r);
    bit [33:0] line;
    int unsigned part;
    int unsigned alloc;
    int unsigned key;
    if (!entry_line.exists(r.cmt_qid)) return;
    line = entry_line[r.cmt_qid];
    part = entry_part[r.cmt_qid];
    alloc = entry_alloc[r.cmt_qid];
    if (part < 4) commits[part]++;

    // Count the working set's hits
    if (part == guarded && working.exists(line)) begin
      working_ops++;
      if (r.dop_valid && (r.dop_kind == AKG_DOP_READ || r.dop_kind == AKG_DOP_WRITE)) working_hits++;
    end

    if (!r.ms_alloc || r.ms_alloc_noalloc) return;
    key = int'(r.ms_alloc_line % sets) * ways + r.ms_alloc_way;
    if (resident.exists(key)) begin
      if (alloc == guarded) own_evictions++;
      else begin
        violations++;
        akg_report::fail($sformatf("%s, cycle %0d: line %09h of partition %0d left way %0d of set %0d through a miss of partition %0d (line %09h, requester %0d)",
                                   name, r.cycle, resident[key], guarded, r.ms_alloc_way, r.ms_alloc_line % sets,
                                   alloc, r.ms_alloc_line, part));
      end
      resident.delete(key);
    end
    if (armed && alloc == guarded) begin
      resident[key] = r.ms_alloc_line;
      guarded_allocations++;
    end
  endfunction

  // Check a tag write that left a valid way invalid
  function void invalidated(longint unsigned cycle, int unsigned set, int unsigned way, bit [33:0] line,
                            int unsigned cause);
    int unsigned key;
    key = set * ways + way;
    if (!resident.exists(key)) return;

    // A lost tag gives no line, only the set
    if (cause == AKG_INV_TAG_LOST) begin
      violations++;
      akg_report::fail($sformatf("%s, cycle %0d: line %09h of partition %0d left way %0d of set %0d because both tag copies were lost",
                                 name, cycle, resident[key], guarded, way, set));
      resident.delete(key);
      return;
    end
    if (resident[key] != line) begin
      violations++;
      akg_report::fail($sformatf("%s, cycle %0d: way %0d of set %0d invalidated with line %09h, but it holds line %09h of partition %0d",
                                 name, cycle, way, set, line, resident[key], guarded));
      resident.delete(key);
      return;
    end
    case (cause)
      AKG_INV_MAINT: begin
        if (command_covers(set, way, line)) maintenance_drops++;
        else begin
          violations++;
          akg_report::fail($sformatf("%s, cycle %0d: line %09h of partition %0d left way %0d of set %0d through a maintenance step of a command that does not cover it (op %0d scope %0d)",
                                     name, cycle, line, guarded, way, set, command_op, command_scope));
        end
      end
      AKG_INV_RETIRE: retires++;
      default: begin
        violations++;
        akg_report::fail($sformatf("%s, cycle %0d: line %09h of partition %0d left way %0d of set %0d by an invalidation of cause %0d",
                                   name, cycle, line, guarded, way, set, cause));
      end
    endcase
    resident.delete(key);
  endfunction
endclass
