// Register, cache placement and counter models

typedef enum int {
  REG_CONST,
  REG_RO,
  REG_RW,
  REG_W1C,
  REG_CLEAR,
  REG_WO,
  REG_CMD
} akg_reg_access_e;

class akg_reg;
  string name;
  bit [11:0] offset;
  akg_reg_access_e access;
  bit [31:0] reset_value;

  // Bits that a write can change, or for a W1C register the bits that clear
  bit [31:0] bits;
  bit [31:0] value;

  function new(string name, bit [11:0] offset, akg_reg_access_e access, bit [31:0] reset_value, bit [31:0] bits);
    this.name = name;
    this.offset = offset;
    this.access = access;
    this.reset_value = reset_value;
    this.bits = bits;
    this.value = reset_value;
  endfunction
endclass

// Predicted register contents of the build
class akg_reg_model;
  int unsigned ways;
  int unsigned sets;
  int unsigned parts;
  akg_reg regs[$];
  akg_reg by_word[int unsigned];
  bit maint_busy;

  function new(int unsigned ways, int unsigned sets, int unsigned parts);
    bit [31:0] groups;
    bit is_large;
    this.ways = ways;
    this.sets = sets;
    this.parts = parts;
    is_large = ways == 16;
    groups = (32'd1 << (ways / 4)) - 1;

    // Identification and status
    add("ID", AKG_SLC_ID_OFFSET, REG_CONST, AKG_SLC_ID_VALUE, 0);
    add("VERSION", AKG_SLC_VERSION_OFFSET, REG_CONST,
        (AKG_SLC_VERSION_MAJOR_VALUE << AKG_SLC_VERSION_MAJOR_SHIFT) | AKG_SLC_VERSION_MINOR_VALUE, 0);
    add("BUILD0", AKG_SLC_BUILD0_OFFSET, REG_CONST, is_large ? AKG_SLC_LARGE_BUILD0 : AKG_SLC_SMALL_BUILD0, 0);
    add("BUILD1", AKG_SLC_BUILD1_OFFSET, REG_CONST, is_large ? AKG_SLC_LARGE_BUILD1 : AKG_SLC_SMALL_BUILD1, 0);
    add("STATUS", AKG_SLC_STATUS_OFFSET, REG_RO, 0, 0);

    // Interrupt
    add("IRQ_STATUS", AKG_SLC_IRQ_STATUS_OFFSET, REG_W1C, 0, AKG_SLC_IRQ_ALL_MASK);
    add("IRQ_ENABLE", AKG_SLC_IRQ_ENABLE_OFFSET, REG_RW, 0, AKG_SLC_IRQ_ALL_MASK);

    // Maintenance
    add("MAINT_CMD", AKG_SLC_MAINT_CMD_OFFSET, REG_CMD, 0,
        AKG_SLC_MAINT_CMD_OP_MASK | AKG_SLC_MAINT_CMD_SCOPE_MASK | AKG_SLC_MAINT_CMD_PART_MASK);
    add("MAINT_STATUS", AKG_SLC_MAINT_STATUS_OFFSET, REG_W1C, 0, AKG_SLC_MAINT_STATUS_DONE_MASK);
    add("MAINT_BASE_LO", AKG_SLC_MAINT_BASE_LO_OFFSET, REG_RW, 0, AKG_SLC_MAINT_BASE_LO_ADDR_MASK);
    add("MAINT_BASE_HI", AKG_SLC_MAINT_BASE_HI_OFFSET, REG_RW, 0, AKG_SLC_MAINT_BASE_HI_ADDR_MASK);
    add("MAINT_LINES", AKG_SLC_MAINT_LINES_OFFSET, REG_RW, 0, AKG_SLC_MAINT_LINES_MASK);
    add("MAINT_SETWAY", AKG_SLC_MAINT_SETWAY_OFFSET, REG_RW, 0,
        AKG_SLC_MAINT_SETWAY_SET_MASK | AKG_SLC_MAINT_SETWAY_WAY_MASK);

    // Patrol scrubber
    add("SCRUB_CTRL", AKG_SLC_SCRUB_CTRL_OFFSET, REG_RW, AKG_SLC_SCRUB_CTRL_RESET,
        AKG_SLC_SCRUB_CTRL_ENABLE_MASK | AKG_SLC_SCRUB_CTRL_INTERVAL_MASK);

    // Error log
    add("ERR_STATUS", AKG_SLC_ERR_STATUS_OFFSET, REG_W1C, 0, AKG_SLC_ERR_STATUS_VALID_MASK);
    add("ERR_ADDR_LO", AKG_SLC_ERR_ADDR_LO_OFFSET, REG_RO, 0, 0);
    add("ERR_ADDR_HI", AKG_SLC_ERR_ADDR_HI_OFFSET, REG_RO, 0, 0);
    for (int k = 0; k < AKG_SLC_ERR_COUNT_WORDS; k++)
      add($sformatf("ERR_COUNT%0d", k), AKG_SLC_ERR_COUNT_OFFSET(k), REG_CLEAR, 0, 0);

    // Group masks
    for (int p = 0; p < parts; p++) add($sformatf("GMASK%0d", p), AKG_SLC_GMASK_OFFSET(p), REG_RW, groups, groups);

    // Failed-line table
    add("FLT_STATUS", AKG_SLC_FLT_STATUS_OFFSET, REG_RO, 0, 0);
    add("FLT_CLEAR", AKG_SLC_FLT_CLEAR_OFFSET, REG_WO, 0, 0);
    add("FLT_DROP_LO", AKG_SLC_FLT_DROP_LO_OFFSET, REG_RO, 0, 0);
    add("FLT_DROP_HI", AKG_SLC_FLT_DROP_HI_OFFSET, REG_RO, 0, 0);
    for (int i = 0; i < AKG_SLC_FLT_ENTRIES; i++) begin
      add($sformatf("FLT_LINE%0d_LO", i), AKG_SLC_FLT_LINE_LO_OFFSET(i), REG_RO, 0, 0);
      add($sformatf("FLT_LINE%0d_HI", i), AKG_SLC_FLT_LINE_HI_OFFSET(i), REG_RO, 0, 0);
    end

    // Counters
    for (int p = 0; p < parts; p++) begin
      add($sformatf("HIT%0d", p), AKG_SLC_CNT_HIT_OFFSET(p), REG_CLEAR, 0, 0);
      add($sformatf("MISS%0d", p), AKG_SLC_CNT_MISS_OFFSET(p), REG_CLEAR, 0, 0);
      add($sformatf("EVICT%0d", p), AKG_SLC_CNT_EVICT_OFFSET(p), REG_CLEAR, 0, 0);
      add($sformatf("WBACK%0d", p), AKG_SLC_CNT_WBACK_OFFSET(p), REG_CLEAR, 0, 0);
    end
  endfunction

  local function void add(string name, bit [11:0] offset, akg_reg_access_e access, bit [31:0] reset_value,
                          bit [31:0] bits);
    akg_reg r;
    r = new(name, offset, access, reset_value, bits);
    regs.push_back(r);
    by_word[offset >> 2] = r;
  endfunction

  function akg_reg find(bit [11:0] addr);
    if (by_word.exists(addr >> 2)) return by_word[addr >> 2];
    return null;
  endfunction

  function bit mapped(bit [11:0] addr);
    return by_word.exists(addr >> 2);
  endfunction

  function void reset();
    foreach (regs[i]) regs[i].value = regs[i].reset_value;
    maint_busy = 0;
  endfunction

  function void set(bit [11:0] addr, bit [31:0] value);
    akg_reg r;
    r = find(addr);
    if (r != null) r.value = value;
  endfunction

  // Value a read must return, zero for an unmapped or write-only register
  function bit [31:0] read_value(bit [11:0] addr);
    akg_reg r;
    r = find(addr);
    if (r == null || r.access == REG_WO) return 0;
    return r.value;
  endfunction

  static function bit [31:0] lanes(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Tell whether MAINT_CMD refuses the value with PSLVERR
  function bit refuses(bit [31:0] cmd);
    int unsigned scope;
    int unsigned part;
    bit [31:0] setway;
    scope = (cmd & AKG_SLC_MAINT_CMD_SCOPE_MASK) >> AKG_SLC_MAINT_CMD_SCOPE_SHIFT;
    part = (cmd & AKG_SLC_MAINT_CMD_PART_MASK) >> AKG_SLC_MAINT_CMD_PART_SHIFT;
    setway = read_value(AKG_SLC_MAINT_SETWAY_OFFSET);
    if (maint_busy || scope == 3 || part >= parts) return 1;
    if (scope == AKG_SLC_MAINT_SCOPE_SETWAY &&
        (((setway & AKG_SLC_MAINT_SETWAY_SET_MASK) >> AKG_SLC_MAINT_SETWAY_SET_SHIFT) >= sets ||
         ((setway & AKG_SLC_MAINT_SETWAY_WAY_MASK) >> AKG_SLC_MAINT_SETWAY_WAY_SHIFT) >= ways))
      return 1;
    return 0;
  endfunction

  // Apply a write and return the PSLVERR it must get. A command that starts sets started.
  function bit write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit started);
    akg_reg r;
    bit [31:0] keep;
    started = 0;
    r = find(addr);
    if (r == null) return 1;
    keep = lanes(strb) & r.bits;
    case (r.access)
      REG_RW: r.value = (r.value & ~keep) | (data & keep);
      REG_W1C: begin
        r.value = r.value & ~(data & keep);

        // Clearing VALID clears the whole capture
        if (addr >> 2 == AKG_SLC_ERR_STATUS_OFFSET >> 2 && (data & keep & AKG_SLC_ERR_STATUS_VALID_MASK)) begin
          r.value = 0;
          set(AKG_SLC_ERR_ADDR_LO_OFFSET, 0);
          set(AKG_SLC_ERR_ADDR_HI_OFFSET, 0);
        end
      end
      REG_CLEAR: r.value = 0;
      REG_CMD: begin
        if (refuses(data)) return 1;
        if (strb[0]) begin
          r.value = data & r.bits;
          started = 1;
        end
      end
      default: ;
    endcase
    return 0;
  endfunction
endclass

// One set of the placement model
class akg_set_state;
  bit valid[16];
  bit dirty[16];
  bit [33:0] line[16];
  int unsigned position[16];
  int unsigned counter;

  function new();
    for (int w = 0; w < 16; w++) position[w] = w % 4;
  endfunction
endclass

// Tags, positions and dirty bits of the sets a test touches, for operations that complete one at
// a time, and the counts each partition must show
class akg_cache_model;
  int unsigned ways;
  int unsigned sets;
  int unsigned parts;
  int unsigned groups;

  bit [3:0] mask[4];
  akg_set_state state[int unsigned];

  // Counts per partition
  longint unsigned hits[4];
  longint unsigned misses[4];
  longint unsigned evicts[4];
  longint unsigned wbacks[4];

  function new(int unsigned ways, int unsigned sets, int unsigned parts);
    this.ways = ways;
    this.sets = sets;
    this.parts = parts;
    groups = ways / 4;
    reset();
  endfunction

  function void reset();
    foreach (mask[p]) mask[p] = 4'((1 << groups) - 1);
    state.delete();
    clear_counts();
  endfunction

  function void clear_counts();
    foreach (hits[p]) begin
      hits[p] = 0;
      misses[p] = 0;
      evicts[p] = 0;
      wbacks[p] = 0;
    end
  endfunction

  // Return a set's state, in way order if no operation has touched it since reset
  function akg_set_state of_set(int unsigned set);
    if (!state.exists(set)) state[set] = new();
    return state[set];
  endfunction

  function int unsigned set_of(bit [33:0] l);
    return int'(l % sets);
  endfunction

  // Return the way holding the line, or -1
  function int find(bit [33:0] l);
    akg_set_state s;
    s = of_set(set_of(l));
    for (int w = 0; w < ways; w++) if (s.valid[w] && s.line[w] == l) return w;
    return -1;
  endfunction

  function bit is_dirty(bit [33:0] l);
    int way;
    way = find(l);
    return way >= 0 && state[set_of(l)].dirty[way];
  endfunction

  local function void promote(akg_set_state s, int unsigned way);
    int unsigned base;
    base = way / 4 * 4;
    if (s.position[way] == 3) return;
    for (int w = base; w < base + 4; w++) begin
      if (s.position[w] == s.position[way] + 1) begin
        s.position[w]--;
        break;
      end
    end
    s.position[way]++;
  endfunction

  // Apply one line operation that completes before the next starts, and return what it did:
  // 0 hit, 1 allocating miss, 2 miss without allocation
  function int unsigned access(bit [33:0] l, bit write, int unsigned part, int alloc_part = -1);
    akg_set_state s;
    int way;
    int unsigned group;
    bit found;
    if (alloc_part < 0) alloc_part = part;
    s = of_set(set_of(l));
    way = find(l);
    if (way >= 0) begin
      hits[part]++;
      if (write) s.dirty[way] = 1;
      promote(s, way);
      return 0;
    end
    misses[part]++;
    found = 0;
    for (int k = 0; k < groups; k++) begin
      group = (s.counter + k) % groups;
      if (mask[alloc_part][group]) begin
        found = 1;
        break;
      end
    end
    if (!found) return 2;
    for (int w = group * 4; w < group * 4 + 4; w++) if (s.position[w] == 0) way = w;
    if (s.valid[way]) begin
      evicts[part]++;
      if (s.dirty[way]) wbacks[part]++;
    end
    s.valid[way] = 1;
    s.dirty[way] = write;
    s.line[way] = l;
    s.counter = (group + 1) % groups;
    return 1;
  endfunction

  // Apply a maintenance command's action on one way, and count its write-back
  function void maintain(int unsigned set, int unsigned way, int unsigned op, int unsigned part);
    akg_set_state s;
    s = of_set(set);
    if (!s.valid[way]) return;
    if (op != AKG_SLC_MAINT_OP_INVALIDATE && s.dirty[way]) wbacks[part]++;
    if (op == AKG_SLC_MAINT_OP_CLEAN) begin
      s.dirty[way] = 0;
    end else if (op != AKG_SLC_MAINT_OP_NONE) begin
      s.valid[way] = 0;
      s.dirty[way] = 0;
    end
  endfunction
endclass
