// Data array unit test environment
`include "akg_defs.vh"

package data_tb_pkg;

  localparam int SET_W = 3;
  localparam int WAY_W = 2;
  localparam int ROW_W = SET_W + WAY_W;
  localparam int ROWS = 1 << ROW_W;
  localparam int WBUFS = 4;
  localparam int SLOTS = 64;
  localparam int WRITE_SLOTS = 56;
  localparam int HOLD_DELAY = 5;
  localparam int QUIET = 400;
  localparam int TAG_W = 34 - SET_W;
  localparam int RT_DELAY = 4;
  localparam int SCRUB_QUIET = 120;
  localparam int REFILL_GAP = 24;

  localparam int READ = 0;
  localparam int WRITE = 1;
  localparam int EVICT = 2;
  localparam int WTHRU = 3;
  localparam int FWD = 4;
  localparam int FILL = 5;
  localparam int RESP = 6;

  typedef bit [511:0] line_t;

  // Directed op description
  typedef struct {
    int kind;
    int row;
    int half;
    int full;
    int resp;
    bit write;
    bit noalloc;
    int ntgt;
    int nwr;
    int latency;
    bit [1:0] wdb_ue;
    bit [1:0] fwd_ue;
    bit [7:0] fill_ue;
    bit [3:0] tgt_wdb_ue;
    bit nofetch;
    bit expect_drop;
    bit keep_tag;
  } spec_t;

  typedef struct {
    longint due;
    int ntgt;
    bit [3:0] tgt_write;
    bit [23:0] tgt_slot;
    bit [1:0] resp;
    line_t data;
    bit [7:0] ue;
    bit nofetch;
  } fill_t;

  // Check bits computed from the code definition, independent of the RTL encoder
  function automatic bit [71:0] encode_word(bit [63:0] data);
    bit [6:0] ham;
    int pos;
    ham = '0;
    pos = 2;
    for (int i = 0; i < 64; i++) begin
      pos++;
      while ((pos & (pos - 1)) == 0) pos++;
      for (int j = 0; j < 7; j++) if (((pos >> j) & 1) == 1) ham[j] ^= data[i];
    end
    return {^{data, ham}, ham, data};
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int i = 0; i < 16; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic spec_t make_spec(int kind, int row, int half = 3, int full = 3);
    spec_t s;
    s.kind = kind;
    s.row = row;
    s.half = half;
    s.full = full;
    s.resp = 0;
    s.write = 0;
    s.noalloc = 0;
    s.ntgt = 1;
    s.nwr = 0;
    s.latency = 0;
    s.wdb_ue = 0;
    s.fwd_ue = 0;
    s.fill_ue = 0;
    s.tgt_wdb_ue = 0;
    s.nofetch = 0;
    s.expect_drop = 0;
    s.keep_tag = 0;
    return s;
  endfunction

  class data_env;
    virtual data_if vif;
    longint cycle;
    int passed;
    int failed;

    // Reference model of the array
    line_t mem[ROWS];
    int flips[ROWS][8];
    longint last_touch[ROWS];
    longint scrub_touch[ROWS];
    int cleared_level[ROWS][8];
    longint cleared_at[ROWS][8];

    // Model tags and dirty bits
    bit [TAG_W-1:0] row_tag[ROWS];
    bit [TAG_W-1:0] old_tag[ROWS];
    bit tag_history[ROWS][longint];
    bit row_dirty[ROWS];
    longint row_block_until[ROWS];

    // Track retire expectations
    // The model keeps the word mask of a line whose state a failed read-modify-write of a clean
    // line or a fill told the unit. Directed tests check every eviction against it.
    bit mask_known[ROWS];
    bit refused_raise[ROWS];
    bit [7:0] mask_words[ROWS];
    bit exact_masks;
    bit rt_auto;
    bit rt_retry_off;
    longint rt_done_due[$];
    int rt_done_row[$];
    bit [TAG_W-1:0] rt_done_tag[$];
    bit rt_done_any[$];
    int rt_want;
    bit rt_force_retry;
    bit rt_evict_now;
    bit honor_room;
    int room_waits;
    int retires;
    int retires_any;
    int retires_wb;
    int retries;
    int drops;
    int stale_tags;
    int last_rt_row;

    // Track buffer read errors
    bit [1:0] wdb_ue[SLOTS];
    bit [1:0] fwd_ue_req[longint];

    // Front buffers and expectations
    line_t wdb_data[SLOTS];
    bit [63:0] wdb_strb[SLOTS];
    bit rd_busy[SLOTS];
    bit wr_busy[SLOTS];
    line_t exp_rd_data[SLOTS];
    bit [3:0] exp_rd_resp[SLOTS];
    bit [1:0] exp_rd_chk[SLOTS];
    longint rd_issue[SLOTS];
    int rd_latency[SLOTS];
    bit exp_wr[SLOTS];
    bit [1:0] exp_wr_resp[SLOTS];
    longint wr_issue[SLOTS];
    int wr_bound;
    int worst_write;

    // Write-back buffer stub
    line_t wbuf_line[WBUFS];
    int fwd_pending[WBUFS];
    bit wb_busy[WBUFS];
    line_t wb_exp_data[WBUFS];
    bit [63:0] wb_exp_strb[WBUFS];
    bit wb_exp_poison[WBUFS];
    bit wb_exp_drop[WBUFS];
    bit wb_exact[WBUFS];
    bit [7:0] wb_exp_words[WBUFS];
    bit [7:0] wb_ue_words[WBUFS];
    bit [1:0] wb_exp_chk[WBUFS];
    int wb_exp_slot[WBUFS];
    bit cmp_enable;
    bit cmp_valid;
    int cmp_slot;
    bit [1:0] cmp_resp;

    // Read port stubs, keyed by request cycle
    int wdb_req[longint];
    int wbuf_req[longint];
    fill_t fill_q[$];

    // Tag pipe stub
    int owed;
    int bubble_due[longint];
    bit write_bubbles;
    bit random_ops;
    int idle_percent;
    bit flips_enable;
    bit buffer_errors;
    spec_t op_q[$];
    int hot_rows[4];

    // Injected bit flips for the testbench top
    int flip_row[$];
    int flip_bank[$];
    int flip_bit[$];
    int ce_events;
    int ue_events;

    function new(virtual data_if vif);
      this.vif = vif;
      cycle = 0;
      passed = 0;
      failed = 0;
      owed = 0;
      write_bubbles = 1;
      random_ops = 0;
      idle_percent = 10;
      flips_enable = 0;
      buffer_errors = 0;
      cmp_enable = 0;
      cmp_valid = 0;
      wr_bound = 1000;
      worst_write = 0;
      rt_auto = 1;
      retires = 0;
      retires_any = 0;
      retires_wb = 0;
      exact_masks = 0;
      rt_want = -1;
      rt_force_retry = 0;
      rt_evict_now = 0;
      honor_room = 1;
      room_waits = 0;
      retries = 0;
      drops = 0;
      stale_tags = 0;
      for (int i = 0; i < SLOTS; i++) wdb_ue[i] = 0;
      for (int r = 0; r < ROWS; r++) begin
        mem[r] = '0;
        row_tag[r] = {$urandom, $urandom};
        old_tag[r] = row_tag[r];
        tag_history[r][longint'(row_tag[r])] = 1;
        row_dirty[r] = 0;
        row_block_until[r] = 0;
        mask_known[r] = 0;
        refused_raise[r] = 0;
        mask_words[r] = 8'h00;
        last_touch[r] = 0;
        scrub_touch[r] = 0;
        for (int w = 0; w < 8; w++) begin
          flips[r][w] = 0;
          cleared_level[r][w] = 0;
          cleared_at[r][w] = 0;
        end
      end
      for (int i = 0; i < WBUFS; i++) begin
        wbuf_line[i] = random_line();
        fwd_pending[i] = 0;
        wb_busy[i] = 0;
      end
      for (int i = 0; i < 4; i++) hot_rows[i] = i;
    endfunction

    // Count a failure and go on
    // The summary line still comes, and the top ends with $fatal.
    function void fail(string msg);
      failed++;
      $display("ERROR: cycle %0d: %s", cycle, msg);
    endfunction

    // Reset values of the driven inputs
    function void drive_idle();
      vif.tp_dop_valid = 0;
      vif.tp_dop_kind = 0;
      vif.tp_dop_set = 0;
      vif.tp_dop_way = 0;
      vif.tp_dop_slot = 0;
      vif.tp_dop_write = 0;
      vif.tp_dop_half = 0;
      vif.tp_dop_half_full = 0;
      vif.tp_dop_resp = 0;
      vif.tp_dop_mshr = 0;
      vif.tp_dop_wbuf = 0;
      vif.tp_dop_noalloc = 0;
      vif.ms_dt_fill_valid = 0;
      vif.ms_dt_fill_ntgt = 0;
      vif.ms_dt_fill_tgt_write = 0;
      vif.ms_dt_fill_tgt_slot = 0;
      vif.ms_dt_fill_resp = 0;
      vif.ms_dt_fill_data = '0;
      vif.ms_dt_fill_ue = 0;
      vif.ms_dt_fill_nofetch = 0;
      vif.tp_dop_tag = 0;
      vif.tp_dop_dirty = 0;
      vif.fe_wdb_rd_data = '0;
      vif.fe_wdb_rd_strb = '0;
      vif.fe_wdb_rd_ue = 0;
      vif.wb_dt_rd_data = '0;
      vif.wb_dt_rd_ue = 0;
      vif.wb_dt_rd_wait = 0;
      vif.tp_rt_ready = 0;
      vif.tp_rt_done_valid = 0;
      vif.tp_rt_done_retry = 0;
      vif.tp_rt_done_wb = 0;
      vif.wb_dt_cmp_valid = 0;
      vif.wb_dt_cmp_slot = 0;
      vif.wb_dt_cmp_resp = 0;
    endfunction

    function bit [7:0] touched_words(bit [63:0] strb);
      for (int w = 0; w < 8; w++) touched_words[w] = |strb[w*8+:8];
    endfunction

    function bit half_ue(int row, int h);
      for (int w = 0; w < 4; w++) if (flips[row][h*4+w] == 2) return 1;
      return 0;
    endfunction

    // Keep the cleared level for a while, because the error event follows the commit and a
    // deferred read-modify-write reads the row well after it
    function void clear_half(int row, int h);
      for (int w = 0; w < 4; w++) begin
        if (flips[row][h*4+w] != 0) begin
          cleared_level[row][h*4+w] = flips[row][h*4+w];
          cleared_at[row][h*4+w] = cycle;
        end
        flips[row][h*4+w] = 0;
      end
    endfunction

    function int free_read_slot();
      int start = $urandom_range(SLOTS - 1);
      for (int i = 0; i < SLOTS; i++) if (!rd_busy[(start+i)%SLOTS]) return (start + i) % SLOTS;
      return -1;
    endfunction

    function int free_write_slot();
      int start = $urandom_range(WRITE_SLOTS - 1);
      for (int i = 0; i < WRITE_SLOTS; i++)
      if (!wr_busy[(start+i)%WRITE_SLOTS]) return (start + i) % WRITE_SLOTS;
      return -1;
    endfunction

    function int free_wbuf();
      int start = $urandom_range(WBUFS - 1);
      for (int i = 0; i < WBUFS; i++) if (!wb_busy[(start+i)%WBUFS]) return (start + i) % WBUFS;
      return -1;
    endfunction

    function int count_free_write();
      int n = 0;
      for (int i = 0; i < WRITE_SLOTS; i++) if (!wr_busy[i]) n++;
      return n;
    endfunction

    function int count_free_read();
      int n = 0;
      for (int i = 0; i < SLOTS; i++) if (!rd_busy[i]) n++;
      return n;
    endfunction

    function bit [31:0] partial_strobes();
      bit [31:0] s = $urandom;
      if (s == '1) s[$urandom_range(31)] = 0;
      if (s == '0) s[$urandom_range(31)] = 1;
      return s;
    endfunction

    function void set_read_expect(int slot, line_t data, bit [3:0] resp, bit [1:0] chk,
                                  int latency);
      rd_busy[slot] = 1;
      exp_rd_data[slot] = data;
      exp_rd_resp[slot] = resp;
      exp_rd_chk[slot] = chk;
      rd_issue[slot] = cycle;
      rd_latency[slot] = latency;
    endfunction

    function void set_write_expect(int slot, bit [1:0] resp);
      wr_busy[slot] = 1;
      exp_wr[slot] = 1;
      exp_wr_resp[slot] = resp;
      wr_issue[slot] = cycle;
    endfunction

    function void drive_op(int kind, int row, int slot);
      vif.tp_dop_valid = 1;
      vif.tp_dop_kind = kind[2:0];
      vif.tp_dop_set = row[ROW_W-1:WAY_W];
      vif.tp_dop_way = row[WAY_W-1:0];
      vif.tp_dop_slot = slot[5:0];
      vif.tp_dop_mshr = $urandom;
      vif.tp_dop_wbuf = $urandom;
      vif.tp_dop_write = $urandom;
      vif.tp_dop_half = $urandom;
      vif.tp_dop_half_full = $urandom;
      vif.tp_dop_resp = 0;
      vif.tp_dop_noalloc = 0;
      vif.tp_dop_tag = row_tag[row];
      vif.tp_dop_dirty = row_dirty[row];
    endfunction

    // Issue one op to the model and the unit
    // Returns 0 if a resource is busy.
    function bit issue(spec_t s);
      int slot;
      int idx;
      bit [1:0] ue;
      if (cycle < row_block_until[s.row] && (s.kind == READ || s.kind == WRITE || s.kind == EVICT ||
                                             s.kind == FILL))
        return 0;
      case (s.kind)
        READ: begin
          slot = free_read_slot();
          if (slot < 0) return 0;
          ue = {half_ue(s.row, 1), half_ue(s.row, 0)};
          set_read_expect(slot, mem[s.row], {ue[1] ? 2'b10 : 2'b00, ue[0] ? 2'b10 : 2'b00}, ~ue,
                          s.latency);
          drive_op(READ, s.row, slot);
          last_touch[s.row] = cycle;
          // A failed read of a clean line tells the unit that memory holds every word
          if (ue != 0 && !row_dirty[s.row]) begin
            mask_known[s.row] = 1;
            mask_words[s.row] = 8'h00;
          end
        end
        WRITE: begin
          line_t data;
          bit [63:0] strb;
          bit [1:0] rmw;
          bit fail_rmw;
          slot = free_write_slot();
          if (slot < 0) return 0;
          data = random_line();
          strb = '0;
          for (int h = 0; h < 2; h++)
          if (s.half[h]) strb[h*32+:32] = s.full[h] ? 32'hffff_ffff : partial_strobes();
          wdb_data[slot] = data;
          wdb_strb[slot] = strb;
          rmw = s.half[1:0] & ~s.full[1:0];
          fail_rmw = (rmw[0] && half_ue(s.row, 0)) || (rmw[1] && half_ue(s.row, 1));
          wdb_ue[slot] = s.wdb_ue;
          if (!fail_rmw && s.wdb_ue == 0) begin
            for (int b = 0; b < 64; b++) if (strb[b]) mem[s.row][b*8+:8] = data[b*8+:8];
            for (int h = 0; h < 2; h++) if (s.half[h]) clear_half(s.row, h);
          end
          set_write_expect(slot, (fail_rmw || s.wdb_ue != 0) ? 2'b10 : 2'b00);
          drive_op(WRITE, s.row, slot);
          vif.tp_dop_half = s.half[1:0];
          vif.tp_dop_half_full = s.half[1:0] & s.full[1:0];
          // Only an applied write adds words to the mask of a failed line, and a refused write of
          // a clean line raises a retire with an empty mask
          if (!fail_rmw && s.wdb_ue == 0) mask_words[s.row] |= touched_words(strb);
          else if (!row_dirty[s.row]) begin
            if (!fail_rmw) refused_raise[s.row] = 1;
            mask_known[s.row] = 1;
            mask_words[s.row] = 8'h00;
          end
          row_dirty[s.row] = 1;
          last_touch[s.row] = cycle;
          if (write_bubbles) owed++;
        end
        EVICT: begin
          idx = free_wbuf();
          if (idx < 0) return 0;
          ue = {half_ue(s.row, 1), half_ue(s.row, 0)};
          wb_busy[idx] = 1;
          wb_exp_data[idx] = mem[s.row];
          wb_exp_strb[idx] = '1;
          wb_exp_poison[idx] = |ue;
          wb_exp_chk[idx] = ~ue;
          wb_exp_slot[idx] = -1;
          wb_exp_drop[idx] = s.expect_drop;
          wb_exact[idx] = exact_masks;
          wb_exp_words[idx] = mask_known[s.row] ? mask_words[s.row] : 8'hff;
          for (int w = 0; w < 8; w++) wb_ue_words[idx][w] = (flips[s.row][w] == 2);
          if (s.expect_drop && wb_exp_words[idx] != 8'h00)
            fail($sformatf("row %0d expected dropped, model mask %h", s.row, wb_exp_words[idx]));
          drive_op(EVICT, s.row, $urandom);
          vif.tp_dop_wbuf   = idx[1:0];
          last_touch[s.row] = cycle;
        end
        WTHRU: begin
          slot = free_write_slot();
          idx  = free_wbuf();
          if (slot < 0 || idx < 0) return 0;
          wdb_data[slot] = random_line();
          wdb_strb[slot] = {$urandom, $urandom};
          wr_busy[slot] = 1;
          wb_busy[idx] = 1;
          wb_exp_data[idx] = wdb_data[slot];
          wb_exp_strb[idx] = wdb_strb[slot];
          wb_exp_poison[idx] = 0;
          wb_exp_chk[idx] = 2'b11;
          wb_exp_slot[idx] = slot;
          wdb_ue[slot] = s.wdb_ue;
          wb_exp_drop[idx] = (s.wdb_ue != 0);
          wb_exact[idx] = 1;
          wb_exp_words[idx] = 8'hff;
          wb_ue_words[idx] = 8'h00;
          drive_op(WTHRU, $urandom_range(ROWS - 1), slot);
          vif.tp_dop_wbuf = idx[1:0];
        end
        FWD: begin
          slot = free_read_slot();
          if (slot < 0) return 0;
          idx = $urandom_range(WBUFS - 1);
          fwd_pending[idx]++;
          set_read_expect(slot, wbuf_line[idx], {
                          s.fwd_ue[1] ? 2'b10 : 2'b00, s.fwd_ue[0] ? 2'b10 : 2'b00}, ~s.fwd_ue, 0);
          fwd_ue_req[cycle] = s.fwd_ue;
          drive_op(FWD, $urandom_range(ROWS - 1), slot);
          vif.tp_dop_wbuf = idx[1:0];
        end
        RESP: begin
          slot = s.write ? free_write_slot() : free_read_slot();
          if (slot < 0) return 0;
          if (s.write) set_write_expect(slot, s.resp[1:0]);
          else set_read_expect(slot, '0, {s.resp[1:0], s.resp[1:0]}, 2'b00, 0);
          drive_op(RESP, $urandom_range(ROWS - 1), slot);
          vif.tp_dop_write = s.write;
          vif.tp_dop_resp  = s.resp[1:0];
        end
        FILL: begin
          fill_t f;
          line_t line;
          int slots[4];
          bit [7:0] bad;
          bit [3:0] tgt_err;
          bit [1:0] bad_half;
          bit applied;
          bit [7:0] applied_words;
          if (count_free_write() < s.nwr || count_free_read() < s.ntgt - s.nwr) return 0;
          line = random_line();
          f.due = cycle + 2;
          f.ntgt = s.ntgt;
          f.tgt_write = 0;
          f.tgt_slot = $urandom;
          f.resp = s.resp[1:0];
          f.data = line;
          f.ue = (s.resp == 0 && !s.nofetch) ? s.fill_ue : 8'h00;
          f.nofetch = s.nofetch;
          bad = s.nofetch ? 8'hff : f.ue;
          tgt_err = 0;
          applied = 0;
          applied_words = 0;
          for (int t = 0; t < s.ntgt; t++) begin
            if (t < s.nwr) begin
              bit [7:0] touched;
              bit [7:0] covered;
              slots[t] = free_write_slot();
              wr_busy[slots[t]] = 1;
              wdb_data[slots[t]] = random_line();
              wdb_strb[slots[t]] = {$urandom, $urandom};
              if ($urandom_range(3) == 0) wdb_strb[slots[t]][$urandom_range(7)*8+:8] = 8'hff;
              if (s.nofetch && (t == 0 || s.full == 3)) wdb_strb[slots[t]] = '1;
              if (s.nofetch && t > 0 && s.full == 1) begin
                for (int w = 0; w < 8; w++)
                wdb_strb[slots[t]][w*8+:8] = {8{wdb_strb[slots[t]][w*8]}};
                // Keep one word at least, because the directed tests expect the merge to change
                // the line
                if (wdb_strb[slots[t]] == '0) wdb_strb[slots[t]][7:0] = 8'hff;
              end
              wdb_ue[slots[t]] = {1'b0, s.tgt_wdb_ue[t]};
              f.tgt_write[t]   = 1;
              for (int w = 0; w < 8; w++) begin
                touched[w] = |wdb_strb[slots[t]][w*8+:8];
                covered[w] = &wdb_strb[slots[t]][w*8+:8];
              end
              if (s.resp == 0 && s.tgt_wdb_ue[t]) tgt_err[t] = 1;
              else if (s.resp == 0 && (touched & ~covered & bad) != 0) tgt_err[t] = 1;
              else if (s.resp == 0) begin
                bad &= ~covered;
                applied = 1;
                applied_words |= touched;
                for (int b = 0; b < 64; b++)
                if (wdb_strb[slots[t]][b]) line[b*8+:8] = wdb_data[slots[t]][b*8+:8];
              end
            end else begin
              slots[t] = free_read_slot();
              rd_busy[slots[t]] = 1;
            end
            f.tgt_slot[t*6+:6] = slots[t][5:0];
          end
          bad_half = {|bad[7:4], |bad[3:0]};
          for (int t = 0; t < s.ntgt; t++) begin
            if (t < s.nwr) set_write_expect(slots[t], tgt_err[t] ? 2'b10 : s.resp[1:0]);
            else if (s.resp == 0)
              set_read_expect(slots[t], line, {
                              bad_half[1] ? 2'b10 : 2'b00, bad_half[0] ? 2'b10 : 2'b00}, ~bad_half,
                              0);
            else set_read_expect(slots[t], line, {s.resp[1:0], s.resp[1:0]}, 2'b00, 0);
          end
          if (s.resp == 0 && !s.noalloc) begin
            mem[s.row] = line;
            for (int h = 0; h < 2; h++) clear_half(s.row, h);
            for (int w = 0; w < 8; w++) if (bad[w]) flips[s.row][w] = 2;
          end
          fill_q.push_back(f);
          drive_op(FILL, s.row, $urandom);
          vif.tp_dop_resp = s.resp[1:0];
          vif.tp_dop_noalloc = s.noalloc;
          if (s.resp == 0 && !s.noalloc) begin
            if (!s.keep_tag) begin
              old_tag[s.row] = row_tag[s.row];
              row_tag[s.row] = {$urandom, $urandom};
              tag_history[s.row][longint'(row_tag[s.row])] = 1;
            end
            row_dirty[s.row] = (s.nwr > 0);
            mask_known[s.row] = (bad != 0) || (s.nwr > 0 && !applied);
            if (s.nwr > 0 && !applied) refused_raise[s.row] = 1;
            mask_words[s.row] = applied_words;
            vif.tp_dop_tag = row_tag[s.row];
          end
          last_touch[s.row] = cycle;
          if (s.ntgt > 1) owed += s.ntgt - 1;
        end
        default: return 0;
      endcase
      return 1;
    endfunction

    function spec_t random_spec();
      spec_t s;
      int pick = $urandom_range(99);
      int row = ($urandom_range(99) < 70) ? hot_rows[$urandom_range(3)] : $urandom_range(ROWS - 1);
      s = make_spec(READ, row);
      if (pick < 35) s.kind = READ;
      else if (pick < 60) s.kind = WRITE;
      else if (pick < 68) s.kind = EVICT;
      else if (pick < 74) s.kind = WTHRU;
      else if (pick < 80) s.kind = FWD;
      else if (pick < 92) s.kind = FILL;
      else s.kind = RESP;
      s.half  = $urandom_range(1, 3);
      s.full  = $urandom_range(3);
      s.resp  = $urandom_range(3);
      s.write = $urandom;
      if (buffer_errors && $urandom_range(99) < 4) begin
        s.wdb_ue = $urandom_range(1, 3);
        s.fwd_ue = $urandom_range(1, 3);
      end
      if (s.kind == FILL) begin
        if (buffer_errors && $urandom_range(99) < 8) s.fill_ue = 8'h1 << $urandom_range(7);
        if (buffer_errors && $urandom_range(99) < 5) s.tgt_wdb_ue = 4'h1 << $urandom_range(3);
        pick = $urandom_range(99);
        s.ntgt = (pick < 5) ? 0 : (pick < 50) ? 1 : $urandom_range(2, 4);
        s.nwr = $urandom_range(s.ntgt);
        s.resp = ($urandom_range(99) < 85) ? 0 : $urandom_range(2, 3);
        s.noalloc = ($urandom_range(99) < 10);
        if (s.nwr > 0 && s.resp == 0 && $urandom_range(99) < 15) begin
          s.nofetch = 1;
          if (buffer_errors && $urandom_range(99) < 30) s.tgt_wdb_ue[0] = 1;
        end
      end
      return s;
    endfunction

    // Check registered outputs of the current cycle
    function void check_outputs();
      int s;
      bit ok;
      if (vif.dt_ret_valid) begin
        s = vif.dt_ret_slot;
        if (vif.dt_ret_write) begin
          if (!exp_wr[s]) fail($sformatf("unexpected write completion for slot %0d", s));
          else begin
            if (vif.dt_ret_resp[1:0] != exp_wr_resp[s])
              fail($sformatf(
                   "slot %0d write resp %0d, expected %0d", s, vif.dt_ret_resp[1:0], exp_wr_resp[s]
                   ));
            else passed++;
            if (cycle - wr_issue[s] > worst_write) worst_write = cycle - wr_issue[s];
            if (cycle - wr_issue[s] > wr_bound)
              fail($sformatf("slot %0d write completed after %0d cycles", s, cycle - wr_issue[s]));
            exp_wr[s]  = 0;
            wr_busy[s] = 0;
          end
        end else begin
          if (!rd_busy[s]) fail($sformatf("unexpected read return for slot %0d", s));
          else begin
            ok = (vif.dt_ret_resp == exp_rd_resp[s]);
            for (int h = 0; h < 2; h++)
            if (exp_rd_chk[s][h] && vif.dt_ret_data[h*256+:256] != exp_rd_data[s][h*256+:256])
              ok = 0;
            if (!ok)
              fail($sformatf(
                   "slot %0d read data or resp wrong (resp %h, expected %h)",
                   s,
                   vif.dt_ret_resp,
                   exp_rd_resp[s]
                   ));
            else passed++;
            if (rd_latency[s] > 0 && cycle - rd_issue[s] != rd_latency[s])
              fail($sformatf(
                   "slot %0d read returned after %0d cycles, expected %0d",
                   s,
                   cycle - rd_issue[s],
                   rd_latency[s]
                   ));
            rd_busy[s] = 0;
          end
        end
      end

      if (vif.dt_wb_valid) begin
        s = vif.dt_wb_idx;
        if (!wb_busy[s]) fail($sformatf("unexpected write-back data for entry %0d", s));
        else if (vif.dt_wb_drop || wb_exp_drop[s]) begin
          if (!vif.dt_wb_drop) fail($sformatf("write-back entry %0d not dropped", s));
          else if (!wb_exp_drop[s] && wb_exact[s] && wb_exp_words[s] != 8'h00)
            fail($sformatf("write-back entry %0d dropped, expected words %h", s, wb_exp_words[s]));
          else passed++;
          drops++;
          wb_busy[s] = 0;
          if (wb_exp_slot[s] >= 0) wr_busy[wb_exp_slot[s]] = 0;
        end else begin
          if (wb_exp_slot[s] < 0)
            for (int w = 0; w < 8; w++) wb_exp_strb[s][w*8+:8] = {8{vif.dt_wb_words[w]}};
          ok = (vif.dt_wb_strb == wb_exp_strb[s]) &&
              (vif.dt_wb_poison == ((wb_ue_words[s] & vif.dt_wb_words) != 8'h00));
          if (wb_exact[s] && vif.dt_wb_words != wb_exp_words[s]) begin
            fail($sformatf("write-back entry %0d words %h, expected %h", s, vif.dt_wb_words,
                           wb_exp_words[s]));
            ok = 1;
          end
          for (int h = 0; h < 2; h++)
          if (wb_exp_chk[s][h] && vif.dt_wb_data[h*256+:256] != wb_exp_data[s][h*256+:256]) ok = 0;
          if (!ok) fail($sformatf("write-back entry %0d payload wrong", s));
          else passed++;
          wb_busy[s] = 0;
          if (wb_exp_slot[s] >= 0) wr_busy[wb_exp_slot[s]] = 0;
        end
      end

      if (vif.dt_err_valid) begin
        int row = {vif.dt_err_addr[6+:SET_W], vif.dt_err_addr[6+SET_W+:WAY_W]};
        int want = (vif.dt_err_code == `AKG_ERR_DATA_UE) ? 2 : 1;
        bit found = 0;
        for (int w = 0; w < 8; w++)
        if (flips[row][w] == want || (cleared_level[row][w] == want && cycle - cleared_at[row][w] < QUIET / 2))
          found = 1;
        if (vif.dt_err_code != `AKG_ERR_DATA_UE && vif.dt_err_code != `AKG_ERR_DATA_CE)
          fail($sformatf("error code %0d", vif.dt_err_code));
        else if (!found || vif.dt_err_addr[`AKG_ADDR_W-1:ROW_W+6] != 0 || vif.dt_err_addr[5:0] != 0)
          fail($sformatf("error code %0d names row %0d without such a flip", vif.dt_err_code, row));
        if (want == 2) ue_events++;
        else ce_events++;
      end

      if (vif.dt_hold_req) bubble_due[cycle+HOLD_DELAY]++;
    endfunction

    // Inject a flip into a quiet row
    function void maybe_flip();
      int row = $urandom_range(ROWS - 1);
      int word = $urandom_range(7);
      int first;
      int second;
      if (cycle - last_touch[row] < QUIET || cycle - scrub_touch[row] < SCRUB_QUIET ||
          flips[row][word] != 0)
        return;
      first = $urandom_range(71);
      flip_row.push_back(row);
      flip_bank.push_back(word / 4);
      flip_bit.push_back((word % 4) * 72 + first);
      flips[row][word] = 1;
      if ($urandom_range(99) < 40) begin
        second = (first + $urandom_range(1, 71)) % 72;
        flip_row.push_back(row);
        flip_bank.push_back(word / 4);
        flip_bit.push_back((word % 4) * 72 + second);
        flips[row][word] = 2;
      end
    endfunction

    function void inject(int row, int word, int nbits);
      int first = $urandom_range(71);
      for (int i = 0; i < nbits; i++) begin
        flip_row.push_back(row);
        flip_bank.push_back(word / 4);
        flip_bit.push_back((word % 4) * 72 + (first + i * 7) % 72);
      end
      flips[row][word] = nbits;
    endfunction

    // Grant a retire that may write back only when its T4 holds no bubble that akg_data asked for
    // A line that turns dirty after the grant is retried instead.
    function bit grant_ok();
      return !bubble_due.exists(cycle + RT_DELAY) || !row_dirty[{vif.dt_rt_set, vif.dt_rt_way}];
    endfunction

    // Take the offered retire
    // Its row must have held an uncorrectable word, or have had a write to its clean line or every
    // write of a fill refused.
    function void grant_retire();
      int row = {vif.dt_rt_set, vif.dt_rt_way};
      bit found = refused_raise[row];
      for (int w = 0; w < 8; w++)
      if (flips[row][w] == 2 || (cleared_level[row][w] == 2 && cycle - cleared_at[row][w] < QUIET))
        found = 1;
      if (!found) fail($sformatf("retire of row %0d without an uncorrectable word", row));
      else if (!vif.dt_rt_any && !tag_history[row].exists(longint'(vif.dt_rt_tag)))
        fail($sformatf("retire of row %0d names tag %h", row, vif.dt_rt_tag));
      else if (!vif.dt_rt_any && vif.dt_rt_tag != row_tag[row] && vif.dt_rt_tag != old_tag[row])
        stale_tags++;
      else passed++;
      retires++;
      last_rt_row = row;
      if (vif.dt_rt_any) retires_any++;
      vif.tp_rt_ready = 1;
      rt_done_due.push_back(cycle + RT_DELAY);
      rt_done_row.push_back(row);
      rt_done_tag.push_back(vif.dt_rt_tag);
      rt_done_any.push_back(vif.dt_rt_any);
    endfunction

    // Hold an op that may raise a retire while the unit has no room for it
    function bit room_wait(spec_t s);
      if (!honor_room || vif.dt_rt_room) return 0;
      return s.kind == READ || s.kind == FILL ||
          (s.kind == WRITE && (((s.half & ~s.full & 3) != 0) || !row_dirty[s.row]));
    endfunction

    // Drive the inputs of the current cycle
    function void drive_inputs();
      spec_t s;
      vif.tp_dop_valid = 0;

      if (wdb_req.exists(cycle - 2)) begin
        vif.fe_wdb_rd_data = wdb_data[wdb_req[cycle-2]];
        vif.fe_wdb_rd_strb = wdb_strb[wdb_req[cycle-2]];
        vif.fe_wdb_rd_ue   = wdb_ue[wdb_req[cycle-2]];
        wdb_req.delete(cycle - 2);
      end else begin
        vif.fe_wdb_rd_data = random_line();
        vif.fe_wdb_rd_strb = {$urandom, $urandom};
        vif.fe_wdb_rd_ue   = $urandom;
      end

      if (wbuf_req.exists(cycle - 2)) begin
        vif.wb_dt_rd_data = wbuf_line[wbuf_req[cycle-2]];
        fwd_pending[wbuf_req[cycle-2]]--;
        wbuf_req.delete(cycle - 2);
      end else vif.wb_dt_rd_data = random_line();
      if (fwd_ue_req.exists(cycle - 2)) begin
        vif.wb_dt_rd_ue = fwd_ue_req[cycle-2];
        fwd_ue_req.delete(cycle - 2);
      end else vif.wb_dt_rd_ue = $urandom;
      vif.wb_dt_rd_wait = ($urandom_range(99) < 10);

      if (fill_q.size() > 0 && fill_q[0].due == cycle) begin
        fill_t f = fill_q.pop_front();
        vif.ms_dt_fill_valid = 1;
        vif.ms_dt_fill_ntgt = f.ntgt[2:0];
        vif.ms_dt_fill_tgt_write = f.tgt_write;
        vif.ms_dt_fill_tgt_slot = f.tgt_slot;
        vif.ms_dt_fill_resp = f.resp;
        vif.ms_dt_fill_data = f.data;
        vif.ms_dt_fill_ue = f.ue;
        vif.ms_dt_fill_nofetch = f.nofetch;
      end else begin
        vif.ms_dt_fill_valid = 0;
        vif.ms_dt_fill_data = random_line();
        vif.ms_dt_fill_ue = $urandom;
        vif.ms_dt_fill_nofetch = $urandom;
      end

      // Tag pipe retire port
      vif.tp_rt_ready = 0;
      vif.tp_rt_done_valid = 0;
      vif.tp_rt_done_retry = 0;
      vif.tp_rt_done_wb = 0;
      rt_evict_now = 0;
      if (rt_done_due.size() > 0 && rt_done_due[0] == cycle) begin
        int row = rt_done_row.pop_front();
        bit [TAG_W-1:0] tag = rt_done_tag.pop_front();
        bit any = rt_done_any.pop_front();
        bit acts = any || (tag == row_tag[row]);
        bit needs_wb = acts && row_dirty[row];
        void'(rt_done_due.pop_front());
        vif.tp_rt_done_valid = 1;
        vif.tp_rt_done_retry = needs_wb && ((free_wbuf() < 0) || rt_force_retry ||
            (owed > 0) || bubble_due.exists(cycle) || (($urandom_range(99) < 20) && !rt_retry_off));
        if (vif.tp_rt_done_retry) retries++;
        else if (acts) begin
          // Write a dirty line back with the retire's own eviction
          if (needs_wb) begin
            spec_t e = make_spec(EVICT, row);
            e.expect_drop = (rt_want == 1);
            void'(issue(e));
            vif.tp_rt_done_wb = 1;
            rt_evict_now = 1;
            retires_wb++;
          end
          // Let later ops find another line in the way, as after a fill into it
          // The row rests for as long as a miss takes to refill it, so no later write is decided
          // before the retire's own eviction.
          row_block_until[row] = cycle + REFILL_GAP;
          row_dirty[row] = 0;
          mask_known[row] = 0;
          old_tag[row] = row_tag[row];
          row_tag[row] = {$urandom, $urandom};
          tag_history[row][longint'(row_tag[row])] = 1;
        end
      end
      if (rt_auto && vif.dt_rt_valid && grant_ok() && $urandom_range(99) < 50) grant_retire();

      // Change a write-back entry that no forward is reading
      begin
        int idx = $urandom_range(WBUFS - 1);
        if (fwd_pending[idx] == 0 && $urandom_range(99) < 5) wbuf_line[idx] = random_line();
      end

      // Write-through completions
      if (!cmp_valid && cmp_enable && $urandom_range(99) < 5) begin
        int slot = WRITE_SLOTS + $urandom_range(SLOTS - WRITE_SLOTS - 1);
        if (!wr_busy[slot]) begin
          cmp_valid = 1;
          cmp_slot = slot;
          cmp_resp = $urandom;
          wr_busy[slot] = 1;
        end
      end
      vif.wb_dt_cmp_valid = cmp_valid;
      vif.wb_dt_cmp_slot  = cmp_slot[5:0];
      vif.wb_dt_cmp_resp  = cmp_resp;

      // Drive the tag pipe
      // Owed bubbles come first, then directed or random ops.
      if (bubble_due.exists(cycle)) begin
        owed += bubble_due[cycle];
        bubble_due.delete(cycle);
      end
      if (!vif.dt_init_done || rt_evict_now) return;
      if (owed > 0) owed--;
      else if (op_q.size() > 0) begin
        if (room_wait(op_q[0])) room_waits++;
        else if (issue(op_q[0])) void'(op_q.pop_front());
      end else if (random_ops && $urandom_range(99) >= idle_percent) begin
        s = random_spec();
        if (room_wait(s)) room_waits++;
        else void'(issue(s));
      end

      if (flips_enable && $urandom_range(99) < 2) maybe_flip();
      if (random_ops && cycle % 700 == 0)
        for (int i = 0; i < 4; i++) hot_rows[i] = $urandom_range(ROWS - 1);
    endfunction

    // Sample the outputs that answer this cycle's inputs
    function void sample_comb();
      if (vif.dt_wdb_rd_valid) begin
        if (!wr_busy[vif.dt_wdb_rd_slot])
          fail($sformatf("write data read of idle slot %0d", vif.dt_wdb_rd_slot));
        wdb_req[cycle] = vif.dt_wdb_rd_slot;
      end
      if (vif.dt_wb_rd_valid) wbuf_req[cycle] = vif.dt_wb_rd_idx;
      if (cmp_valid && vif.dt_wb_cmp_ready) begin
        exp_wr[cmp_slot] = 1;
        exp_wr_resp[cmp_slot] = cmp_resp;
        wr_issue[cmp_slot] = cycle;
        cmp_valid = 0;
      end
    endfunction

    task step();
      @(posedge vif.clk);
      #1;
      cycle++;
      check_outputs();
      drive_inputs();
      #1;
      sample_comb();
    endtask

    function bit outstanding();
      if (op_q.size() > 0 || fill_q.size() > 0 || cmp_valid) return 1;
      if (rt_auto && (vif.dt_rt_valid || rt_done_due.size() > 0)) return 1;
      for (int i = 0; i < SLOTS; i++) if (rd_busy[i] || wr_busy[i]) return 1;
      for (int i = 0; i < WBUFS; i++) if (wb_busy[i]) return 1;
      return 0;
    endfunction

    // Stop new work and wait until everything has returned
    task drain(string name, int limit = 2000);
      bit saved_random = random_ops;
      bit saved_cmp = cmp_enable;
      int n = 0;
      random_ops = 0;
      cmp_enable = 0;
      while (outstanding() && n < limit) begin
        step();
        n++;
      end
      if (outstanding()) fail($sformatf("%s: work still outstanding after %0d cycles", name, n));
      repeat (60) step();
      random_ops = saved_random;
      cmp_enable = saved_cmp;
      $display("[%0d] %s done: %0d passed, %0d failed", cycle, name, passed, failed);
    endtask

    task run_ops(string name, spec_t ops[$]);
      foreach (ops[i]) op_q.push_back(ops[i]);
      drain(name);
    endtask

    // Directed and random tests
    task test_latency();
      spec_t ops[$];
      spec_t s;
      ops.push_back(make_spec(WRITE, 3, 3, 3));
      run_ops("latency setup", ops);
      ops.delete();
      s = make_spec(READ, 3);
      s.latency = 3;
      ops.push_back(s);
      run_ops("idle read hit returns in D3", ops);
    endtask

    task test_write_order();
      spec_t ops[$];
      for (int bubbles = 0; bubbles < 2; bubbles++) begin
        write_bubbles = bubbles;
        ops.delete();
        ops.push_back(make_spec(WRITE, 5, 1, 0));
        ops.push_back(make_spec(WRITE, 5, 1, 1));
        ops.push_back(make_spec(READ, 5));
        ops.push_back(make_spec(WRITE, 6, 3, 3));
        ops.push_back(make_spec(WRITE, 6, 2, 0));
        ops.push_back(make_spec(READ, 6));
        ops.push_back(make_spec(WRITE, 7, 2, 0));
        ops.push_back(make_spec(WRITE, 7, 3, 3));
        ops.push_back(make_spec(WRITE, 7, 1, 0));
        ops.push_back(make_spec(EVICT, 7));
        ops.push_back(make_spec(READ, 7));
        run_ops($sformatf("partial then full write, full then partial (write bubbles %0d)", bubbles
                ), ops);
      end
      write_bubbles = 1;
    endtask

    task test_starvation();
      spec_t ops[$];
      int saved = wr_bound;
      wr_bound = 40;
      for (int i = 0; i < 60; i++) ops.push_back(make_spec(READ, 16 + i % 8));
      ops.push_back(make_spec(WRITE, 17, 1, 0));
      for (int i = 0; i < 200; i++) ops.push_back(make_spec(READ, (i % 5 == 0) ? 17 : 16 + i % 8));
      ops.push_back(make_spec(WRITE, 18, 2, 0));
      ops.push_back(make_spec(WRITE, 19, 3, 1));
      for (int i = 0; i < 100; i++) ops.push_back(make_spec(READ, 18 + i % 2));
      run_ops("partial write inside back-to-back read hits", ops);
      wr_bound = saved;
    endtask

    task test_errors();
      spec_t ops[$];
      int ce_before;
      int ue_before;
      ops.push_back(make_spec(WRITE, 9, 3, 3));
      ops.push_back(make_spec(WRITE, 10, 3, 3));
      ops.push_back(make_spec(WRITE, 11, 3, 3));
      run_ops("error setup", ops);

      ce_before = ce_events;
      inject(9, 1, 1);
      inject(9, 6, 1);
      repeat (2) step();
      ops.delete();
      ops.push_back(make_spec(READ, 9));
      ops.push_back(make_spec(READ, 9));
      run_ops("single-bit errors corrected", ops);
      if (ce_events == ce_before) fail("no corrected-error event");

      ue_before = ue_events;
      inject(10, 6, 2);
      repeat (2) step();
      ops.delete();
      ops.push_back(make_spec(READ, 10));
      ops.push_back(make_spec(WRITE, 10, 2, 0));
      ops.push_back(make_spec(WRITE, 10, 1, 0));
      ops.push_back(make_spec(READ, 10));
      ops.push_back(make_spec(EVICT, 10));
      run_ops("double-bit error gives SLVERR and poison", ops);
      if (ue_events == ue_before) fail("no uncorrectable-error event");

      ops.delete();
      ops.push_back(make_spec(WRITE, 10, 2, 2));
      ops.push_back(make_spec(READ, 10));
      run_ops("full write clears an uncorrectable half", ops);

      inject(11, 2, 1);
      repeat (2) step();
      ops.delete();
      ops.push_back(make_spec(WRITE, 11, 1, 0));
      ops.push_back(make_spec(READ, 11));
      run_ops("read-modify-write over a corrected word", ops);
    endtask

    task test_fill();
      spec_t ops[$];
      spec_t s;
      for (int i = 0; i < 10; i++) ops.push_back(make_spec(READ, 20 + i % 4));
      s = make_spec(FILL, 12);
      s.ntgt = 4;
      s.nwr = 2;
      ops.push_back(s);
      ops.push_back(make_spec(READ, 12));
      for (int i = 0; i < 10; i++) ops.push_back(make_spec(READ, 20 + i % 4));
      s.row = 13;
      s.nwr = 4;
      ops.push_back(s);
      ops.push_back(make_spec(WRITE, 13, 1, 0));
      ops.push_back(make_spec(READ, 13));
      s.row  = 14;
      s.nwr  = 1;
      s.ntgt = 3;
      s.resp = 2;
      ops.push_back(s);
      ops.push_back(make_spec(READ, 14));
      s.row  = 15;
      s.resp = 3;
      ops.push_back(s);
      s.row = 15;
      s.resp = 0;
      s.noalloc = 1;
      s.nwr = 0;
      ops.push_back(s);
      ops.push_back(make_spec(READ, 15));
      s.noalloc = 0;
      s.ntgt = 0;
      s.row = 16;
      ops.push_back(s);
      ops.push_back(make_spec(READ, 16));
      for (int i = 0; i < 6; i++) begin
        s.row  = 24 + i;
        s.ntgt = 1;
        ops.push_back(s);
      end
      for (int i = 0; i < 6; i++) ops.push_back(make_spec(READ, 24 + i));
      run_ops("fills with merged targets and error responses", ops);
    endtask

    // Wait for a retire of the row
    // Retires ahead of it are taken too. The retire's own eviction of a dirty line is checked
    // against the model's mask, and must be dropped exactly when the line is expected clean.
    task expect_retire(string name, int row, bit clean, bit retry = 0);
      int n = 0;
      bit seen = 0;
      bit saved_exact = exact_masks;
      exact_masks = 1;
      while (!seen && n < 300) begin
        step();
        n++;
        if (vif.dt_rt_valid && !vif.tp_rt_ready && grant_ok()) begin
          seen = ({vif.dt_rt_set, vif.dt_rt_way} == row);
          if (seen && clean != (mask_known[row] && mask_words[row] == 8'h00))
            fail($sformatf("%s: model mask of row %0d disagrees with the test", name, row));
          rt_want = seen ? clean : -1;
          rt_force_retry = seen && retry;
          grant_retire();
          while (rt_done_due.size() > 0) step();
          rt_want = -1;
          rt_force_retry = 0;
          if (seen && retry) begin
            seen  = 0;
            retry = 0;
          end
        end
      end
      exact_masks = saved_exact;
      if (!seen) fail($sformatf("%s: no retire of row %0d", name, row));
      $display("[%0d] %s done: %0d passed, %0d failed", cycle, name, passed, failed);
    endtask

    // Test retires
    // The testbench top holds the scrubber off.
    task test_retire();
      spec_t ops[$];
      spec_t s;
      rt_auto = 0;
      for (int r = 1; r < 4; r++) ops.push_back(make_spec(WRITE, r, 3, 3));
      run_ops("retire setup", ops);

      inject(1, 2, 2);
      repeat (2) step();
      ops.delete();
      ops.push_back(make_spec(READ, 1));
      run_ops("uncorrectable read", ops);
      expect_retire("read raises a retire", 1, 0);

      row_dirty[2] = 0;
      inject(2, 1, 2);
      repeat (2) step();
      ops.delete();
      ops.push_back(make_spec(WRITE, 2, 1, 0));
      s = make_spec(EVICT, 2);
      s.expect_drop = 1;
      ops.push_back(s);
      run_ops("failed read-modify-write of a clean line, then its eviction", ops);
      expect_retire("clean retire, retried once", 2, 1, 1);

      row_dirty[3] = 0;
      inject(3, 5, 2);
      repeat (2) step();
      ops.delete();
      ops.push_back(make_spec(WRITE, 3, 2, 0));
      ops.push_back(make_spec(WRITE, 3, 1, 1));
      ops.push_back(make_spec(EVICT, 3));
      run_ops("failed read-modify-write, then a write to the line", ops);
      expect_retire("later write clears the clean flag", 3, 0);

      row_dirty[4] = 1;
      inject(4, 0, 2);
      repeat (2) step();
      ops.delete();
      ops.push_back(make_spec(WRITE, 4, 1, 0));
      ops.push_back(make_spec(EVICT, 4));
      run_ops("failed read-modify-write of a dirty line", ops);
      expect_retire("dirty line retire is not clean", 4, 0);

      row_dirty[5] = 0;
      inject(5, 1, 2);
      repeat (2) step();
      ops.delete();
      ops.push_back(make_spec(WRITE, 5, 1, 0));
      ops.push_back(make_spec(WRITE, 5, 1, 0));
      s = make_spec(EVICT, 5);
      s.expect_drop = 1;
      ops.push_back(s);
      run_ops("failed read-modify-write, then another failed one", ops);
      expect_retire("a failed write keeps the clean flag", 5, 1);

      row_dirty[6] = 0;
      inject(6, 2, 2);
      repeat (2) step();
      ops.delete();
      ops.push_back(make_spec(WRITE, 6, 1, 0));
      s = make_spec(WRITE, 6, 2, 2);
      s.wdb_ue = 2;
      ops.push_back(s);
      s = make_spec(EVICT, 6);
      s.expect_drop = 1;
      ops.push_back(s);
      run_ops("failed read-modify-write, then a write with a bad buffer row", ops);
      expect_retire("a write that is not applied keeps the clean flag", 6, 1);
      if (vif.dt_rt_valid) fail("retire queue not empty");

      // Rewrite the failed rows
      // A row left failed keeps raising scrubber retires ahead of the one test_scrub waits for.
      ops.delete();
      for (int r = 1; r < 7; r++) ops.push_back(make_spec(WRITE, r, 3, 3));
      run_ops("rewrite the failed rows", ops);
      rt_auto = 1;
    endtask

    // Evict a failed line around its retire's T4
    // The eviction commits k cycles before the retire's T4, alone or right behind a second failed
    // write to the line, and must be dropped in every case.
    task test_retire_window();
      spec_t ops[$];
      spec_t s;
      int row;
      longint due;
      rt_auto = 0;
      rt_retry_off = 1;
      write_bubbles = 0;
      flush_retires();
      for (int behind = 0; behind < 2; behind++) begin
        for (int k = 1; k < 4 - behind; k++) begin
          row = 9 + behind * 3 + k;
          row_dirty[row] = 0;
          inject(row, 1, 2);
          repeat (2) step();
          ops.delete();
          ops.push_back(make_spec(WRITE, row, 1, 0));
          run_ops($sformatf("failed read-modify-write of row %0d", row), ops);
          wait_retire_offer("retire offered", row);
          while (!grant_ok()) step();
          rt_want = 1;
          grant_retire();
          due = cycle + RT_DELAY;
          while (cycle < due - k - 1 - behind) step();
          if (behind) op_q.push_back(make_spec(WRITE, row, 1, 0));
          s = make_spec(EVICT, row);
          s.expect_drop = 1;
          op_q.push_back(s);
          while (op_q.size() > 0 && cycle < due) step();
          if (cycle != due - k)
            fail($sformatf("eviction of row %0d issued at cycle %0d, not %0d", row, cycle, due - k));
          drain($sformatf("eviction %0d cycle%s before the retire's T4%s", k, (k > 1) ? "s" : "",
                          behind ? ", behind a failed write" : ""));
          rt_want = -1;
          flush_retires();
        end
      end
      if (vif.dt_rt_valid) fail("retire queue not empty");

      // Rewrite the failed rows
      ops.delete();
      for (int r = 10; r < 15; r++) ops.push_back(make_spec(WRITE, r, 3, 3));
      run_ops("rewrite the failed rows", ops);
      write_bubbles = 1;
      rt_retry_off = 0;
      rt_auto = 1;
    endtask

    // Wait for the head retire of the row to be offered, grant it and wait for its T4
    task grant_head(string name, int row);
      wait_retire_offer(name, row);
      while (!grant_ok()) step();
      grant_retire();
      while (rt_done_due.size() > 0) step();
    endtask

    // Test the word mask of a retire against fills, later raises and undecided writes
    // Every eviction is checked against the model's mask, and the retire's own eviction too. The
    // testbench top holds the scrubber off.
    task test_retire_masks();
      spec_t ops[$];
      spec_t s;
      int row;
      longint due;
      rt_auto = 0;
      rt_retry_off = 1;
      exact_masks = 1;
      flush_retires();

      // A refill of the line while its retire waits at the head
      // The fill keeps the tag and covers no word, so the head takes the fill's empty mask.
      row = 2;
      row_dirty[row] = 0;
      inject(row, 1, 2);
      repeat (2) step();
      ops.push_back(make_spec(WRITE, row, 1, 0));
      run_ops("failed read-modify-write of a clean line", ops);
      wait_retire_offer("retire offered and held", row);
      ops.delete();
      s = make_spec(FILL, row);
      s.nofetch = 1;
      s.keep_tag = 1;
      s.ntgt = 1;
      s.nwr = 1;
      s.tgt_wdb_ue = 4'b0001;
      ops.push_back(s);
      run_ops("refill of the line with a failed full-line write", ops);
      rt_want = 1;
      grant_head("head retire after the refill", row);
      rt_want = -1;
      drain("head retire after the refill drops its eviction");
      flush_retires();

      // A read raise beside a clean head, then an eviction and a write to the other half
      row = 3;
      row_dirty[row] = 0;
      inject(row, 5, 2);
      repeat (2) step();
      ops.delete();
      ops.push_back(make_spec(WRITE, row, 2, 0));
      run_ops("failed read-modify-write of a clean line", ops);
      wait_retire_offer("retire offered and held", row);
      ops.delete();
      ops.push_back(make_spec(READ, row));
      s = make_spec(EVICT, row);
      s.expect_drop = 1;
      ops.push_back(s);
      run_ops("read raise beside the head, then an eviction", ops);
      ops.delete();
      ops.push_back(make_spec(WRITE, row, 1, 0));
      ops.push_back(make_spec(EVICT, row));
      run_ops("write to the other half, then a strobed eviction", ops);
      grant_head("head retire with the strobed mask", row);
      drain("head retire writes back the written words only");
      flush_retires();

      // Writes still undecided at the retire's T4
      // A write to the other half commits k cycles before the T4. A failed one leaves the line
      // to be dropped, and a good one is written back alone.
      for (int good = 0; good < 2; good++) begin
        for (int k = 1; k < 4; k++) begin
          row = 4 + good * 3 + k;
          row_dirty[row] = 0;
          inject(row, 1, 2);
          repeat (2) step();
          ops.delete();
          ops.push_back(make_spec(WRITE, row, 1, 0));
          run_ops($sformatf("failed read-modify-write of row %0d", row), ops);
          wait_retire_offer("retire offered", row);
          while (!grant_ok()) step();
          rt_want = !good;
          grant_retire();
          due = cycle + RT_DELAY;
          while (cycle < due - k - 1) step();
          s = make_spec(WRITE, row, 2, 0);
          if (!good) s.wdb_ue = 2;
          op_q.push_back(s);
          while (op_q.size() > 0 && cycle < due) step();
          if (cycle != due - k)
            fail($sformatf("write to row %0d issued at cycle %0d, not %0d", row, cycle, due - k));
          drain($sformatf("%s write %0d cycle%s before the retire's T4", good ? "good" : "failed",
                          k, (k > 1) ? "s" : ""));
          rt_want = -1;
          flush_retires();
        end
      end

      // A deferred read-modify-write behind a fill's row write
      // The fill installs the line clean with word 1 bad, and the write to word 0 reissues
      // behind the row write and fails. It must raise as an undeferred write would, with an
      // empty mask, so the retire drops the line.
      row = 11;
      ops.delete();
      s = make_spec(FILL, row);
      s.fill_ue = 8'h02;
      ops.push_back(s);
      ops.push_back(make_spec(WRITE, row, 1, 0));
      run_ops("fill with a bad word, then a deferred partial write", ops);
      expect_retire("deferred failed write retires the line clean", row, 1);
      flush_retires();
      if (vif.dt_rt_valid) fail("retire queue not empty");

      // Rewrite the failed rows
      ops.delete();
      for (int r = 2; r < 12; r++) ops.push_back(make_spec(WRITE, r, 3, 3));
      run_ops("rewrite the rows of the mask tests", ops);
      flush_retires();
      exact_masks = 0;
      rt_retry_off = 0;
      rt_auto = 1;
    endtask

    // Take every retire still offered
    task flush_retires(int cycles = 100);
      for (int n = 0; n < cycles; n++) begin
        step();
        if (vif.dt_rt_valid && !vif.tp_rt_ready && grant_ok()) grant_retire();
      end
    endtask

    // Wait for a retire to be offered without taking it
    task wait_retire_offer(string name, int row);
      int n = 0;
      while (!(vif.dt_rt_valid && {vif.dt_rt_set, vif.dt_rt_way} == row) && n < 300) begin
        step();
        n++;
      end
      if (n >= 300) fail($sformatf("%s: no retire of row %0d offered", name, row));
    endtask

    // Wait and check that no retire is offered
    task expect_no_retire(string name, int cycles);
      for (int n = 0; n < cycles; n++) begin
        step();
        if (vif.dt_rt_valid) begin
          fail($sformatf("%s: retire of row %0d offered", name, {vif.dt_rt_set, vif.dt_rt_way}));
          grant_retire();
        end
      end
      $display("[%0d] %s done: %0d passed, %0d failed", cycle, name, passed, failed);
    endtask

    // Test fills allocated without a fetch
    // The line buffer is stale for them, so a word no applied write covers must be poisoned and
    // the line retired. The testbench top holds the scrubber off.
    task test_nofetch();
      spec_t ops[$];
      spec_t s;
      rt_auto = 0;
      flush_retires();

      s = make_spec(FILL, 20);
      s.nofetch = 1;
      s.ntgt = 2;
      s.nwr = 1;
      ops.push_back(s);
      ops.push_back(make_spec(READ, 20));
      run_ops("full-line write without a fetch, good row", ops);
      expect_no_retire("good full-line write raises no retire", 100);

      ops.delete();
      s.row = 21;
      s.tgt_wdb_ue = 4'b0001;
      ops.push_back(s);
      ops.push_back(make_spec(READ, 21));
      run_ops("failed full-line write without a fetch", ops);
      wait_retire_offer("failed full-line write raises a retire", 21);
      ops.delete();
      s = make_spec(EVICT, 21);
      s.expect_drop = 1;
      ops.push_back(s);
      run_ops("eviction of the failed line before its retire", ops);
      expect_retire("failed full-line write retires the line clean", 21, 1);
      flush_retires();

      ops.delete();
      s = make_spec(FILL, 26);
      s.nofetch = 1;
      s.ntgt = 2;
      s.nwr = 1;
      s.tgt_wdb_ue = 4'b0001;
      ops.push_back(s);
      s = make_spec(EVICT, 26);
      s.expect_drop = 1;
      ops.push_back(s);
      run_ops("failed full-line write without a fetch, evicted at once", ops);
      expect_retire("eviction waits for the fill's clean retire", 26, 1);
      flush_retires();

      ops.delete();
      s = make_spec(FILL, 27);
      s.nofetch = 1;
      s.ntgt = 3;
      s.nwr = 2;
      s.full = 1;
      s.tgt_wdb_ue = 4'b0001;
      ops.push_back(s);
      ops.push_back(make_spec(EVICT, 27));
      run_ops("failed full-line write with a merged write, evicted at once", ops);
      expect_retire("eviction of a line with an applied merge is kept", 27, 0);
      flush_retires();

      ops.delete();
      s = make_spec(FILL, 22);
      s.nofetch = 1;
      s.full = 1;
      s.ntgt = 3;
      s.nwr = 2;
      s.tgt_wdb_ue = 4'b0001;
      ops.push_back(s);
      ops.push_back(make_spec(READ, 22));
      ops.push_back(make_spec(EVICT, 22));
      run_ops("failed full-line write with a good write merged behind it", ops);
      expect_retire("merged write clears the clean flag", 22, 0);
      flush_retires();

      ops.delete();
      s = make_spec(FILL, 23);
      s.nofetch = 1;
      s.ntgt = 2;
      s.nwr = 1;
      s.tgt_wdb_ue = 4'b0001;
      ops.push_back(s);
      ops.push_back(make_spec(WRITE, 23, 1, 1));
      ops.push_back(make_spec(READ, 23));
      ops.push_back(make_spec(EVICT, 23));
      run_ops("failed full-line write, then a write to the line", ops);
      expect_retire("later write clears the clean flag", 23, 0);
      flush_retires();

      ops.delete();
      s = make_spec(FILL, 29);
      s.nofetch = 1;
      s.ntgt = 2;
      s.nwr = 1;
      s.tgt_wdb_ue = 4'b0001;
      ops.push_back(s);
      ops.push_back(make_spec(WRITE, 29, 1, 0));
      ops.push_back(make_spec(READ, 29));
      s = make_spec(EVICT, 29);
      s.expect_drop = 1;
      ops.push_back(s);
      run_ops("failed full-line write, then a failed read-modify-write of the line", ops);
      expect_retire("a failed write keeps the fill's clean flag", 29, 1);
      flush_retires();

      ops.delete();
      s = make_spec(FILL, 24);
      s.nofetch = 1;
      s.ntgt = 3;
      s.nwr = 2;
      s.tgt_wdb_ue = 4'b0001;
      ops.push_back(s);
      ops.push_back(make_spec(READ, 24));
      run_ops("failed full-line write, then a full-line write merged behind it", ops);
      expect_no_retire("a covering merged write raises no retire", 100);

      ops.delete();
      s = make_spec(FILL, 25);
      s.nofetch = 1;
      s.noalloc = 1;
      s.ntgt = 2;
      s.nwr = 1;
      s.tgt_wdb_ue = 4'b0001;
      ops.push_back(s);
      run_ops("failed full-line write without a fetch or an allocation", ops);
      expect_no_retire("a fill that allocates nothing raises no retire", 100);
      if (vif.dt_rt_valid) fail("retire queue not empty");

      // Rewrite the failed rows, so the scrubber finds none of them later
      ops.delete();
      for (int r = 20; r < 30; r++) if (r != 28) ops.push_back(make_spec(WRITE, r, 3, 3));
      run_ops("rewrite the failed rows", ops);
      flush_retires();
      rt_auto = 1;
    endtask

    // Test buffer read errors
    task test_buffer_errors();
      spec_t ops[$];
      spec_t s;
      s = make_spec(WRITE, 8, 3, 3);
      ops.push_back(s);
      s.wdb_ue = 1;
      ops.push_back(s);
      ops.push_back(make_spec(READ, 8));
      s = make_spec(WRITE, 8, 2, 0);
      s.wdb_ue = 2;
      ops.push_back(s);
      ops.push_back(make_spec(READ, 8));
      s = make_spec(WTHRU, 0);
      s.wdb_ue = 3;
      ops.push_back(s);
      s = make_spec(FWD, 0);
      s.fwd_ue = 2;
      ops.push_back(s);
      s = make_spec(FILL, 26);
      s.ntgt = 2;
      s.fill_ue = 8'h20;
      ops.push_back(s);
      ops.push_back(make_spec(READ, 26));
      s = make_spec(FILL, 27);
      s.ntgt = 3;
      s.nwr = 2;
      s.tgt_wdb_ue = 4'b0001;
      ops.push_back(s);
      ops.push_back(make_spec(READ, 27));
      s = make_spec(FILL, 28);
      s.ntgt = 3;
      s.nwr = 2;
      s.fill_ue = 8'h03;
      ops.push_back(s);
      ops.push_back(make_spec(READ, 28));
      run_ops("buffer read errors", ops);
    endtask

    task test_random(int cycles);
      random_ops = 1;
      cmp_enable = 1;
      flips_enable = 1;
      buffer_errors = 1;
      for (int i = 0; i < cycles; i++) begin
        step();
        if (i % 5000 == 4999)
          $display(
              "[%0d] random: %0d cycles, %0d passed, %0d failed, %0d CE, %0d UE, worst write %0d",
              cycle,
              i + 1,
              passed,
              failed,
              ce_events,
              ue_events,
              worst_write
          );
      end
      flips_enable  = 0;
      buffer_errors = 0;
      drain("random traffic");
      random_ops = 0;
      cmp_enable = 0;
    endtask

  endclass

endpackage
