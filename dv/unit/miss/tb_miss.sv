// Miss handling unit testbench
`include "akg_defs.vh"

module tb_miss;

  parameter WAYS = 8;
  parameter SETS = 1024;
  parameter MSHRS = 16;
  parameter WBUFS = 8;

  localparam MSHR_W = $clog2(MSHRS);
  localparam WBUF_W = $clog2(WBUFS);
  localparam WAY_W = $clog2(WAYS);
  localparam SET_W = $clog2(SETS);
  localparam SLOT_W = `AKG_SLOT_W;
  localparam LINE_W = `AKG_LINE_W;
  localparam MAX_CYCLES = 200000;
  localparam MAX_REPORTS = 20;

  typedef bit [511:0] line_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Tag pipe side
  logic tp_t1_valid;
  logic [LINE_W-1:0] tp_t1_line;
  logic ms_t2_hit;
  logic [MSHR_W-1:0] ms_t2_idx;
  logic ms_t2_closed;
  logic ms_t2_full;
  logic ms_t2_has_read;
  logic ms_t2_noalloc;
  logic [WAYS-1:0] ms_t2_rsv;
  logic ms_free_valid;
  logic [MSHR_W-1:0] ms_free_idx;
  logic tp_ms_alloc_valid;
  logic [MSHR_W-1:0] tp_ms_alloc_idx;
  logic [LINE_W-1:0] tp_ms_alloc_line;
  logic [WAY_W-1:0] tp_ms_alloc_way;
  logic tp_ms_alloc_noalloc;
  logic tp_ms_alloc_fetch;
  logic tp_ms_alloc_write;
  logic [SLOT_W-1:0] tp_ms_alloc_slot;
  logic tp_ms_merge_valid;
  logic [MSHR_W-1:0] tp_ms_merge_idx;
  logic tp_ms_merge_write;
  logic [SLOT_W-1:0] tp_ms_merge_slot;
  logic ms_fill_valid;
  logic [MSHR_W-1:0] ms_fill_idx;
  logic [LINE_W-1:0] ms_fill_line;
  logic [WAY_W-1:0] ms_fill_way;
  logic ms_fill_dirty;
  logic [1:0] ms_fill_resp;
  logic ms_fill_noalloc;
  logic tp_fill_grant;
  logic tp_fill_cmt_valid;
  logic [MSHR_W-1:0] tp_fill_cmt_idx;
  logic ms_cmt_promote;
  logic [2:0] ms_cmt_ntgt;
  logic ms_dt_fill_valid;
  logic [2:0] ms_dt_fill_ntgt;
  logic [3:0] ms_dt_fill_tgt_write;
  logic [4*SLOT_W-1:0] ms_dt_fill_tgt_slot;
  logic [1:0] ms_dt_fill_resp;
  logic [511:0] ms_dt_fill_data;
  logic ms_fetch_valid;
  logic [MSHR_W-1:0] ms_fetch_idx;
  logic ms_fetch_taken;
  logic [LINE_W-1:0] ms_fetch_taken_line;
  logic [LINE_W-1:0] ms_fetch_kept_line;
  logic wb_fetch_ready;
  logic wb_ms_r_valid;
  logic [MSHR_W-1:0] wb_ms_r_idx;
  logic wb_ms_r_last;
  logic [255:0] wb_ms_r_data;
  logic [1:0] wb_ms_r_resp;
  logic wb_t2_hit;
  logic [WBUF_W-1:0] wb_t2_idx;
  logic wb_t2_fwd;
  logic wb_free_valid;
  logic [WBUF_W-1:0] wb_free_idx;
  logic tp_wb_alloc_valid;
  logic [WBUF_W-1:0] tp_wb_alloc_idx;
  logic [LINE_W-1:0] tp_wb_alloc_line;
  logic tp_wb_alloc_wthru;
  logic [SLOT_W-1:0] tp_wb_alloc_slot;

  // Data side
  logic dt_wb_valid;
  logic [WBUF_W-1:0] dt_wb_idx;
  logic [511:0] dt_wb_data;
  logic [63:0] dt_wb_strb;
  logic dt_wb_poison;
  logic dt_wb_drop;
  logic dt_wb_rd_valid;
  logic [WBUF_W-1:0] dt_wb_rd_idx;
  logic [511:0] wb_dt_rd_data;
  logic wb_dt_cmp_valid;
  logic [SLOT_W-1:0] wb_dt_cmp_slot;
  logic [1:0] wb_dt_cmp_resp;
  logic dt_wb_cmp_ready;
  logic [1:0] wb_dt_rd_ue;
  logic [WBUFS-1:0] wb_busy;
  logic wb_fail_valid;
  logic [`AKG_LINE_W-1:0] wb_fail_line;
  logic wb_fill_err_valid;
  logic [`AKG_ERR_W-1:0] wb_fill_err_code;
  logic [`AKG_ADDR_W-1:0] wb_fill_err_addr;
  logic wb_wr_err_valid;
  logic [`AKG_ERR_W-1:0] wb_wr_err_code;
  logic [`AKG_ADDR_W-1:0] wb_wr_err_addr;
  logic wb_ram_err_valid;
  logic [`AKG_ERR_W-1:0] wb_ram_err_code;
  logic [`AKG_ADDR_W-1:0] wb_ram_err_addr;
  logic [7:0] ms_dt_fill_ue;
  logic ms_dt_fill_nofetch;
  logic ms_err_valid;
  logic [`AKG_ERR_W-1:0] ms_err_code;
  logic [`AKG_ADDR_W-1:0] ms_err_addr;

  // Manager port
  logic [5:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [5:0] m_axi_rid;
  logic [255:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [5:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic m_axi_awuser;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [255:0] m_axi_wdata;
  logic [31:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [5:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;

  akg_mshr #(
      .WAYS (WAYS),
      .SETS (SETS),
      .MSHRS(MSHRS)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .tp_t1_valid(tp_t1_valid),
      .tp_t1_line(tp_t1_line),
      .ms_t2_hit(ms_t2_hit),
      .ms_t2_idx(ms_t2_idx),
      .ms_t2_closed(ms_t2_closed),
      .ms_t2_full(ms_t2_full),
      .ms_t2_has_read(ms_t2_has_read),
      .ms_t2_noalloc(ms_t2_noalloc),
      .ms_t2_rsv(ms_t2_rsv),
      .ms_free_valid(ms_free_valid),
      .ms_free_idx(ms_free_idx),
      .tp_ms_alloc_valid(tp_ms_alloc_valid),
      .tp_ms_alloc_idx(tp_ms_alloc_idx),
      .tp_ms_alloc_line(tp_ms_alloc_line),
      .tp_ms_alloc_way(tp_ms_alloc_way),
      .tp_ms_alloc_noalloc(tp_ms_alloc_noalloc),
      .tp_ms_alloc_fetch(tp_ms_alloc_fetch),
      .tp_ms_alloc_write(tp_ms_alloc_write),
      .tp_ms_alloc_slot(tp_ms_alloc_slot),
      .tp_ms_merge_valid(tp_ms_merge_valid),
      .tp_ms_merge_idx(tp_ms_merge_idx),
      .tp_ms_merge_write(tp_ms_merge_write),
      .tp_ms_merge_slot(tp_ms_merge_slot),
      .ms_fill_valid(ms_fill_valid),
      .ms_fill_idx(ms_fill_idx),
      .ms_fill_line(ms_fill_line),
      .ms_fill_way(ms_fill_way),
      .ms_fill_dirty(ms_fill_dirty),
      .ms_fill_resp(ms_fill_resp),
      .ms_fill_noalloc(ms_fill_noalloc),
      .tp_fill_grant(tp_fill_grant),
      .tp_fill_cmt_valid(tp_fill_cmt_valid),
      .tp_fill_cmt_idx(tp_fill_cmt_idx),
      .ms_cmt_promote(ms_cmt_promote),
      .ms_cmt_ntgt(ms_cmt_ntgt),
      .ms_dt_fill_valid(ms_dt_fill_valid),
      .ms_dt_fill_ntgt(ms_dt_fill_ntgt),
      .ms_dt_fill_tgt_write(ms_dt_fill_tgt_write),
      .ms_dt_fill_tgt_slot(ms_dt_fill_tgt_slot),
      .ms_dt_fill_resp(ms_dt_fill_resp),
      .ms_dt_fill_data(ms_dt_fill_data),
      .ms_dt_fill_ue(ms_dt_fill_ue),
      .ms_dt_fill_nofetch(ms_dt_fill_nofetch),
      .ms_fetch_valid(ms_fetch_valid),
      .ms_fetch_idx(ms_fetch_idx),
      .ms_fetch_taken(ms_fetch_taken),
      .ms_fetch_taken_line(ms_fetch_taken_line),
      .ms_fetch_kept_line(ms_fetch_kept_line),
      .wb_fetch_ready(wb_fetch_ready),
      .wb_ms_r_valid(wb_ms_r_valid),
      .wb_ms_r_idx(wb_ms_r_idx),
      .wb_ms_r_last(wb_ms_r_last),
      .wb_ms_r_data(wb_ms_r_data),
      .wb_ms_r_resp(wb_ms_r_resp),
      .ms_err_valid(ms_err_valid),
      .ms_err_code(ms_err_code),
      .ms_err_addr(ms_err_addr)
  );

  akg_wbuf #(
      .MSHRS(MSHRS),
      .WBUFS(WBUFS)
  ) u_wbuf (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awuser(m_axi_awuser),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .tp_t1_valid(tp_t1_valid),
      .tp_t1_line(tp_t1_line),
      .ms_fetch_valid(ms_fetch_valid),
      .ms_fetch_idx(ms_fetch_idx),
      .ms_fetch_taken(ms_fetch_taken),
      .ms_fetch_taken_line(ms_fetch_taken_line),
      .ms_fetch_kept_line(ms_fetch_kept_line),
      .wb_fetch_ready(wb_fetch_ready),
      .wb_ms_r_valid(wb_ms_r_valid),
      .wb_ms_r_idx(wb_ms_r_idx),
      .wb_ms_r_last(wb_ms_r_last),
      .wb_ms_r_data(wb_ms_r_data),
      .wb_ms_r_resp(wb_ms_r_resp),
      .wb_t2_hit(wb_t2_hit),
      .wb_t2_idx(wb_t2_idx),
      .wb_t2_fwd(wb_t2_fwd),
      .wb_free_valid(wb_free_valid),
      .wb_free_idx(wb_free_idx),
      .tp_wb_alloc_valid(tp_wb_alloc_valid),
      .tp_wb_alloc_idx(tp_wb_alloc_idx),
      .tp_wb_alloc_line(tp_wb_alloc_line),
      .tp_wb_alloc_wthru(tp_wb_alloc_wthru),
      .tp_wb_alloc_slot(tp_wb_alloc_slot),
      .dt_wb_valid(dt_wb_valid),
      .dt_wb_idx(dt_wb_idx),
      .dt_wb_data(dt_wb_data),
      .dt_wb_strb(dt_wb_strb),
      .dt_wb_poison(dt_wb_poison),
      .dt_wb_words(8'hff),
      .dt_wb_drop(dt_wb_drop),
      .dt_wb_rd_valid(dt_wb_rd_valid),
      .dt_wb_rd_idx(dt_wb_rd_idx),
      .wb_dt_rd_data(wb_dt_rd_data),
      .wb_dt_rd_ue(wb_dt_rd_ue),
      .wb_dt_rd_wait(),
      .wb_dt_cmp_valid(wb_dt_cmp_valid),
      .wb_dt_cmp_slot(wb_dt_cmp_slot),
      .wb_dt_cmp_resp(wb_dt_cmp_resp),
      .dt_wb_cmp_ready(dt_wb_cmp_ready),
      .wb_busy(wb_busy),
      .wb_fail_valid(wb_fail_valid),
      .wb_fail_line(wb_fail_line),
      .wb_fill_err_valid(wb_fill_err_valid),
      .wb_fill_err_code(wb_fill_err_code),
      .wb_fill_err_addr(wb_fill_err_addr),
      .wb_wr_err_valid(wb_wr_err_valid),
      .wb_wr_err_code(wb_wr_err_code),
      .wb_wr_err_addr(wb_wr_err_addr),
      .wb_ram_err_valid(wb_ram_err_valid),
      .wb_ram_err_code(wb_ram_err_code),
      .wb_ram_err_addr(wb_ram_err_addr)
  );

  // Scoreboard counters
  int passes = 0;
  int fails = 0;
  longint cyc = 0;

  // Coverage tallies
  int n_alloc = 0;
  int n_merge = 0;
  int n_fill = 0;
  int n_fill4 = 0;
  int n_fill_err = 0;
  int n_direct = 0;
  int n_ar = 0;
  int n_ar_held = 0;
  int n_aw = 0;
  int n_retry = 0;
  int n_wback_err = 0;
  int n_wthru = 0;
  int n_fwd = 0;
  int n_drop = 0;
  int n_flip_fill = 0;
  int n_flip_wthru = 0;
  int n_mshr_full = 0;
  int n_merge_on_grant = 0;

  // Phase knobs, in percent or cycles
  int k_lookup;
  int k_alloc;
  int k_merge;
  int k_wbuf;
  int k_grant;
  int k_fwd;
  int k_cmp;
  int k_overlap;
  int k_full_write;
  int k_ready;
  int k_rerr;
  int k_berr;
  int k_lat_min;
  int k_lat_max;
  int k_flip;
  bit k_quiet;

  // MSHR reference entries
  bit m_valid[MSHRS];
  bit [LINE_W-1:0] m_line[MSHRS];
  bit [WAY_W-1:0] m_way[MSHRS];
  bit m_noalloc[MSHRS];
  bit m_fetch[MSHRS];
  bit m_beat0[MSHRS];
  bit m_complete[MSHRS];
  bit m_closed[MSHRS];
  int m_ntgt[MSHRS];
  bit [3:0] m_tw[MSHRS];
  bit [4*SLOT_W-1:0] m_ts[MSHRS];
  bit m_promote[MSHRS];
  bit m_dirty[MSHRS];
  bit m_has_read[MSHRS];
  bit [1:0] m_resp[MSHRS];
  line_t m_data[MSHRS];
  int fetch_order[$];

  // Write-back reference entries
  bit w_valid[WBUFS];
  longint w_arrive_cyc[WBUFS];
  bit w_refused[WBUFS];
  bit [7:0] m_flip_ue[MSHRS];
  logic [WBUFS-1:0] w_busy_prev = '0;
  bit [LINE_W-1:0] w_line[WBUFS];
  bit w_wthru[WBUFS];
  bit [SLOT_W-1:0] w_slot[WBUFS];
  bit w_arrived[WBUFS];
  bit w_poison[WBUFS];
  line_t w_data[WBUFS];
  bit [63:0] w_strb[WBUFS];
  longint w_due[WBUFS];
  int w_aws[WBUFS];
  int w_errs[WBUFS];
  bit w_done[WBUFS];
  bit [1:0] w_bresp[WBUFS];

  // Expected outputs
  typedef struct {
    longint when;
    int ntgt;
    bit [3:0] tw;
    bit [4*SLOT_W-1:0] ts;
    bit [1:0] resp;
    line_t data;
    bit fetched;
    bit [7:0] ue;
  } fill_exp_t;
  fill_exp_t fill_exp[$];

  typedef struct {
    longint when;
    line_t  data;
  } fwd_exp_t;
  fwd_exp_t fwd_exp[$];

  typedef struct {
    bit [`AKG_ERR_W-1:0] code;
    bit [39:0] addr;
  } err_exp_t;
  err_exp_t err_exp[$];

  bit t2_due;
  bit t2_hit_e;
  int t2_idx_e;
  bit t2_closed_e;
  bit t2_full_e;
  bit t2_has_read_e;
  bit t2_noalloc_e;
  bit [WAYS-1:0] t2_rsv_e;
  bit wt2_hit_e;
  int wt2_idx_e;
  bit wt2_fwd_e;

  longint cmt_at[$];
  int cmt_idx_q[$];

  // Memory model
  line_t mem[longint];
  bit mem_poison[longint];
  line_t ref_mem[longint];

  typedef struct {
    int id;
    longint line;
    line_t data;
    bit [1:0] resp0;
    bit [1:0] resp1;
    int beat;
    longint ready;
  } rd_t;
  rd_t rd_q[$];
  bit r_busy;
  rd_t r_cur;

  typedef struct {
    int id;
    longint line;
    bit user;
  } aw_t;
  aw_t aw_q[$];
  bit [255:0] w_beat_data[$];
  bit [31:0] w_beat_strb[$];
  bit w_beat_last[$];

  typedef struct {
    int id;
    longint line;
    bit [1:0] resp;
    longint ready;
  } b_t;
  b_t b_q[$];
  bit b_busy;
  b_t b_cur;
  b_t b_prev;
  bit b_prev_valid;
  longint wr_open[longint];

  // Report a check
  function automatic void check(bit ok, string what);
    if (ok) passes++;
    else begin
      fails++;
      if (fails <= MAX_REPORTS) $error("cycle %0d: %s", cyc, what);
    end
  endfunction

  // Give a line's initial memory content
  function automatic line_t init_line(longint line);
    line_t value;
    for (int k = 0; k < 16; k++) value[k*32+:32] = 32'(line * 32'h9e3779b1) ^ (k * 32'h01010101);
    return value;
  endfunction

  function automatic line_t mem_read(longint line);
    if (mem.exists(line)) return mem[line];
    return init_line(line);
  endfunction

  function automatic line_t ref_read(longint line);
    if (ref_mem.exists(line)) return ref_mem[line];
    return init_line(line);
  endfunction

  // Merge strobed bytes
  function automatic line_t merge_bytes(line_t old, line_t data, bit [63:0] strb);
    line_t value = old;
    for (int k = 0; k < 64; k++) if (strb[k]) value[k*8+:8] = data[k*8+:8];
    return value;
  endfunction

  function automatic line_t rand_line();
    line_t value;
    for (int k = 0; k < 16; k++) value[k*32+:32] = $urandom;
    return value;
  endfunction

  function automatic bit chance(int percent);
    return ($urandom_range(0, 99) < percent) ? 1 : 0;
  endfunction

  function automatic bit [1:0] pick_resp(int percent);
    if (!chance(percent)) return `AKG_RESP_OKAY;
    return chance(50) ? `AKG_RESP_SLVERR : `AKG_RESP_DECERR;
  endfunction

  function automatic bit [1:0] worse(bit [1:0] a, bit [1:0] b);
    if (b[1] && b > a) return b;
    return a;
  endfunction

  // Find entries holding a line
  function automatic int mshr_find(longint line);
    for (int i = 0; i < MSHRS; i++) if (m_valid[i] && m_line[i] == line) return i;
    return -1;
  endfunction

  function automatic int wbuf_find(longint line);
    for (int i = 0; i < WBUFS; i++) if (w_valid[i] && w_line[i] == line) return i;
    return -1;
  endfunction

  function automatic bit wbuf_unfinished(longint line);
    for (int i = 0; i < WBUFS; i++) if (w_valid[i] && !w_done[i] && w_line[i] == line) return 1;
    return 0;
  endfunction

  // Draw a line from a small pool so lookups and reuse meet
  function automatic longint pool_line();
    longint tag = longint'($urandom_range(0, 255)) * 64'd40961;
    return ((tag << SET_W) | longint'($urandom_range(0, 7))) & ((64'd1 << LINE_W) - 1);
  endfunction

  function automatic bit any_free_mshr();
    for (int i = 0; i < MSHRS; i++) if (!m_valid[i]) return 1;
    return 0;
  endfunction

  function automatic bit any_free_wbuf();
    for (int i = 0; i < WBUFS; i++) if (!w_valid[i]) return 1;
    return 0;
  endfunction

  function automatic bit mshr_idle();
    for (int i = 0; i < MSHRS; i++) if (m_valid[i]) return 0;
    return 1;
  endfunction

  function automatic bit wbuf_idle();
    for (int i = 0; i < WBUFS; i++) if (w_valid[i]) return 0;
    return 1;
  endfunction

  function automatic bit slot_used(bit [SLOT_W-1:0] slot);
    for (int i = 0; i < WBUFS; i++) if (w_valid[i] && w_wthru[i] && w_slot[i] == slot) return 1;
    return 0;
  endfunction

  // Clear every input
  task automatic idle_inputs();
    tp_t1_valid = 1'b0;
    tp_t1_line = '0;
    tp_ms_alloc_valid = 1'b0;
    tp_ms_alloc_idx = '0;
    tp_ms_alloc_line = '0;
    tp_ms_alloc_way = '0;
    tp_ms_alloc_noalloc = 1'b0;
    tp_ms_alloc_fetch = 1'b0;
    tp_ms_alloc_write = 1'b0;
    tp_ms_alloc_slot = '0;
    tp_ms_merge_valid = 1'b0;
    tp_ms_merge_idx = '0;
    tp_ms_merge_write = 1'b0;
    tp_ms_merge_slot = '0;
    tp_fill_grant = 1'b0;
    tp_fill_cmt_valid = 1'b0;
    tp_fill_cmt_idx = '0;
    tp_wb_alloc_valid = 1'b0;
    tp_wb_alloc_idx = '0;
    tp_wb_alloc_line = '0;
    tp_wb_alloc_wthru = 1'b0;
    tp_wb_alloc_slot = '0;
    dt_wb_valid = 1'b0;
    dt_wb_idx = '0;
    dt_wb_data = '0;
    dt_wb_strb = '0;
    dt_wb_poison = 1'b0;
    dt_wb_drop = 1'b0;
    dt_wb_rd_valid = 1'b0;
    dt_wb_rd_idx = '0;
    dt_wb_cmp_ready = 1'b0;
    m_axi_arready = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
  endtask

  // Drop every model entry and transaction, as a reset does
  task automatic reset_models();
    for (int i = 0; i < MSHRS; i++) m_valid[i] = 0;
    for (int i = 0; i < WBUFS; i++) w_valid[i] = 0;
    w_busy_prev = '0;
    fetch_order.delete();
    fill_exp.delete();
    fwd_exp.delete();
    err_exp.delete();
    cmt_at.delete();
    cmt_idx_q.delete();
    rd_q.delete();
    aw_q.delete();
    w_beat_data.delete();
    w_beat_strb.delete();
    w_beat_last.delete();
    b_q.delete();
    wr_open.delete();
    r_busy = 0;
    b_busy = 0;
    b_prev_valid = 0;
    t2_due = 0;
    foreach (mem[line]) ref_mem[line] = mem[line];
    m_axi_rvalid = 1'b0;
    m_axi_bvalid = 1'b0;
  endtask

  // Check registered outputs at the start of a cycle
  task automatic check_outputs();
    if (t2_due) begin
      check(ms_t2_hit == t2_hit_e, $sformatf("ms_t2_hit %0b, expected %0b", ms_t2_hit, t2_hit_e));
      if (t2_hit_e) begin
        check(
            ms_t2_idx == t2_idx_e && ms_t2_closed == t2_closed_e && ms_t2_full == t2_full_e &&
              ms_t2_has_read == t2_has_read_e && ms_t2_noalloc == t2_noalloc_e,
            $sformatf(
            "ms_t2 fields idx %0d closed %0b full %0b read %0b noalloc %0b",
            ms_t2_idx,
            ms_t2_closed,
            ms_t2_full,
            ms_t2_has_read,
            ms_t2_noalloc
            ));
      end
      check(ms_t2_rsv == t2_rsv_e, $sformatf("ms_t2_rsv %h, expected %h", ms_t2_rsv, t2_rsv_e));
      check(
          wb_t2_hit == wt2_hit_e && (!wt2_hit_e || (wb_t2_idx == wt2_idx_e &&
                                                      wb_t2_fwd == wt2_fwd_e)),
          $sformatf(
          "wb_t2 hit %0b idx %0d fwd %0b, expected %0b %0d %0b",
          wb_t2_hit,
          wb_t2_idx,
          wb_t2_fwd,
          wt2_hit_e,
          wt2_idx_e,
          wt2_fwd_e
          ));
    end

    // Free pointers
    check(ms_free_valid == any_free_mshr(), "ms_free_valid");
    if (ms_free_valid) check(!m_valid[ms_free_idx], "ms_free_idx names a busy entry");
    check(wb_free_valid == any_free_wbuf(), "wb_free_valid");
    if (wb_free_valid) check(!w_valid[wb_free_idx], "wb_free_idx names a busy entry");

    // Fill request
    if (ms_fill_valid) begin
      int i = ms_fill_idx;
      check(m_valid[i] && m_complete[i] && !m_closed[i], $sformatf(
            "fill offered for entry %0d not ready", i));
      check(
          ms_fill_line == m_line[i] && ms_fill_way == m_way[i] &&
            ms_fill_dirty == m_dirty[i] && ms_fill_resp == m_resp[i] &&
            ms_fill_noalloc == m_noalloc[i],
          $sformatf("fill fields of entry %0d: resp %0d expected %0d", i, ms_fill_resp, m_resp[i]));
    end

    // Fill descriptor
    if (fill_exp.size() > 0 && fill_exp[0].when == cyc) begin
      fill_exp_t e = fill_exp.pop_front();
      check(ms_dt_fill_valid, "ms_dt_fill_valid missing two cycles after commit");
      check(ms_dt_fill_ntgt == e.ntgt && ms_dt_fill_resp == e.resp, $sformatf(
            "fill descriptor ntgt %0d resp %0d", ms_dt_fill_ntgt, ms_dt_fill_resp));
      for (int t = 0; t < e.ntgt; t++)
      check(
          ms_dt_fill_tgt_slot[t*SLOT_W+:SLOT_W] == e.ts[t*SLOT_W+:SLOT_W] &&
              ms_dt_fill_tgt_write[t] == e.tw[t],
          $sformatf("fill target %0d", t));
      for (int w = 0; w < 8; w++)
      if (e.fetched && !e.ue[w])
        check(ms_dt_fill_data[64*w+:64] == e.data[64*w+:64], $sformatf("fill line data word %0d", w));
      check(ms_dt_fill_ue == e.ue, $sformatf("fill words marked uncorrectable %h, expected %h",
                                             ms_dt_fill_ue, e.ue));
      check(ms_dt_fill_nofetch == !e.fetched, $sformatf("fill without a fetch flag %0b",
                                                        ms_dt_fill_nofetch));
    end else begin
      check(!ms_dt_fill_valid, "ms_dt_fill_valid without a commit");
    end

    // Forward data
    if (fwd_exp.size() > 0 && fwd_exp[0].when == cyc) begin
      fwd_exp_t e = fwd_exp.pop_front();
      check(wb_dt_rd_data == e.data, "forward read data");
      check(wb_dt_rd_ue == 2'b00, "forward data marked uncorrectable");
    end
  endtask

  // Present a lookup and note the expected T2 results
  task automatic drive_lookup();
    int mi;
    int wi;
    longint line;
    t2_due = 0;
    if (!chance(k_lookup)) return;
    case ($urandom_range(
        0, 2
    ))
      0: begin
        mi   = $urandom_range(0, MSHRS - 1);
        line = m_valid[mi] ? m_line[mi] : pool_line();
      end
      1: begin
        wi   = $urandom_range(0, WBUFS - 1);
        line = w_valid[wi] ? w_line[wi] : pool_line();
      end
      default: line = pool_line();
    endcase
    tp_t1_valid = 1'b1;
    tp_t1_line = line;
    t2_due = 1;
    mi = mshr_find(line);
    t2_hit_e = (mi >= 0);
    t2_rsv_e = '0;
    if (mi >= 0) begin
      t2_idx_e = mi;
      t2_closed_e = m_closed[mi];
      t2_full_e = (m_ntgt[mi] == 4);
      t2_has_read_e = m_has_read[mi];
      t2_noalloc_e = m_noalloc[mi];
    end
    for (int i = 0; i < MSHRS; i++)
      if (m_valid[i] && !m_noalloc[i] && m_line[i][SET_W-1:0] == line[SET_W-1:0])
        t2_rsv_e[m_way[i]] = 1'b1;
    wi = wbuf_find(line);
    wt2_hit_e = (wi >= 0);
    if (wi >= 0) begin
      wt2_idx_e = wi;
      wt2_fwd_e = !w_wthru[wi] && w_arrived[wi] && !w_poison[wi];
    end
  endtask

  // Drive the T4 slot: a fill commit, an allocation or a merge
  task automatic drive_t4();
    longint line;
    int i;
    int tries;
    if (cmt_at.size() > 0 && cmt_at[0] == cyc) begin
      void'(cmt_at.pop_front());
      tp_fill_cmt_valid = 1'b1;
      tp_fill_cmt_idx   = cmt_idx_q.pop_front();
      flip_line_buffer(tp_fill_cmt_idx);
      return;
    end
    if (k_quiet) return;

    // Allocate an MSHR
    if (chance(k_alloc) && ms_free_valid) begin
      i = ms_free_idx;
      if (chance(k_overlap)) begin
        int wi = $urandom_range(0, WBUFS - 1);
        line = (w_valid[wi] && !w_done[wi]) ? w_line[wi] : pool_line();
      end else line = pool_line();
      if (mshr_find(line) >= 0) return;
      if (wbuf_find(line) >= 0 && !wbuf_unfinished(line)) return;
      tp_ms_alloc_valid = 1'b1;
      tp_ms_alloc_idx = i;
      tp_ms_alloc_line = line;
      tp_ms_alloc_way = $urandom_range(0, WAYS - 1);
      tp_ms_alloc_slot = $urandom_range(0, 63);
      tp_ms_alloc_noalloc = 1'b0;
      tp_ms_alloc_fetch = 1'b1;
      tp_ms_alloc_write = 1'b0;
      case ($urandom_range(
          0, 99
      ) < k_full_write ? 3 : $urandom_range(
          0, 2
      ))
        0: tp_ms_alloc_noalloc = chance(30);
        1: ;
        2: tp_ms_alloc_write = 1'b1;
        default: begin
          tp_ms_alloc_write = 1'b1;
          tp_ms_alloc_fetch = 1'b0;
        end
      endcase
      return;
    end

    // Merge into an open entry
    if (chance(k_merge)) begin
      for (tries = 0; tries < 4; tries++) begin
        i = $urandom_range(0, MSHRS - 1);
        if (m_valid[i] && !m_closed[i] && m_ntgt[i] < 4) break;
      end
      if (tries == 4) return;
      tp_ms_merge_valid = 1'b1;
      tp_ms_merge_idx   = i;
      tp_ms_merge_write = !m_has_read[i] && !m_noalloc[i] && chance(50);
      tp_ms_merge_slot  = $urandom_range(0, 63);
      return;
    end

    // Allocate a write-back entry
    if (chance(k_wbuf) && wb_free_valid) begin
      line = pool_line();
      if (mshr_find(line) >= 0 || wbuf_find(line) >= 0) return;
      tp_wb_alloc_valid = 1'b1;
      tp_wb_alloc_idx   = wb_free_idx;
      tp_wb_alloc_line  = line;
      tp_wb_alloc_wthru = chance(40);
      tp_wb_alloc_slot  = $urandom_range(0, 63);
      while (tp_wb_alloc_wthru && slot_used(
          tp_wb_alloc_slot
      ))
      tp_wb_alloc_slot = tp_wb_alloc_slot + 1'b1;
    end
  endtask

  // Grant a fill request
  task automatic drive_grant();
    if (!ms_fill_valid || !chance(k_grant)) return;
    tp_fill_grant = 1'b1;
  endtask

  // Deliver write-back data and forward reads
  task automatic drive_data();
    int pick = -1;
    for (int i = 0; i < WBUFS; i++)
      if (w_valid[i] && !w_arrived[i] && w_due[i] <= cyc && (pick < 0 || w_due[i] < w_due[pick]))
        pick = i;
    if (pick >= 0) begin
      dt_wb_valid = 1'b1;
      dt_wb_idx   = pick;
      dt_wb_data  = rand_line();
      if (w_wthru[pick]) begin
        case ($urandom_range(
            0, 3
        ))
          0: dt_wb_strb = '1;
          1: dt_wb_strb = {32'h0, $urandom};
          2: dt_wb_strb = {$urandom, 32'h0};
          default: dt_wb_strb = {$urandom, $urandom};
        endcase
        dt_wb_poison = 1'b0;
      end else begin
        dt_wb_strb   = '1;
        dt_wb_poison = chance(10);
      end
      dt_wb_drop = chance(5);
    end
    if (chance(k_fwd)) begin
      int i = $urandom_range(0, WBUFS - 1);
      if (w_valid[i] && w_arrived[i] && !w_wthru[i]) begin
        dt_wb_rd_valid = 1'b1;
        dt_wb_rd_idx   = i;
      end
    end
    dt_wb_cmp_ready = chance(k_cmp);
  endtask

  // Present R and B and the manager readies
  task automatic drive_memory();
    m_axi_arready = chance(k_ready);
    m_axi_awready = chance(k_ready);
    m_axi_wready  = chance(k_ready);
    if (!r_busy) begin
      int ready[$];
      foreach (rd_q[k]) if (rd_q[k].ready <= cyc) ready.push_back(k);
      if (ready.size() > 0) begin
        int k = ready[$urandom_range(0, ready.size()-1)];
        r_cur = rd_q[k];
        rd_q.delete(k);
        r_busy = 1;
      end
    end
    m_axi_rvalid = r_busy;
    if (r_busy) begin
      m_axi_rid   = r_cur.id;
      m_axi_rdata = r_cur.beat ? r_cur.data[511:256] : r_cur.data[255:0];
      m_axi_rresp = r_cur.beat ? r_cur.resp1 : r_cur.resp0;
      m_axi_rlast = r_cur.beat;
    end
    if (!b_busy) begin
      int ready[$];
      foreach (b_q[k]) if (b_q[k].ready <= cyc) ready.push_back(k);
      if (ready.size() > 0) begin
        int k = ready[$urandom_range(0, ready.size()-1)];
        b_cur = b_q[k];
        b_q.delete(k);
        b_busy = 1;
      end
    end
    m_axi_bvalid = b_busy;
    if (b_busy) begin
      m_axi_bid   = b_cur.id;
      m_axi_bresp = b_cur.resp;
    end
  endtask

  // Apply this cycle's handshakes to the models
  // Flip one or two bits of one word in the line buffer row that a commit is about to read
  task automatic flip_line_buffer(int idx);
    int word;
    int bits;
    int first;
    m_flip_ue[idx] = 8'h00;
    if (!chance(k_flip) || !m_fetch[idx] || m_resp[idx] != `AKG_RESP_OKAY) return;
    word = $urandom_range(0, 7);
    bits = chance(50) ? 2 : 1;
    first = $urandom_range(0, 71);
    for (int k = 0; k < bits; k++) begin
      int index = 72 * (word % 4) + ((k == 0) ? first : (first + $urandom_range(1, 71)) % 72);
      if (word < 4) u_mshr.u_buffer_low.flip_bit(idx, index);
      else u_mshr.u_buffer_high.flip_bit(idx, index);
    end
    if (bits == 2) m_flip_ue[idx][word] = 1'b1;
    n_flip_fill++;
    begin
      err_exp_t e;
      e.code = (bits == 2) ? 4'd14 : 4'd15;
      e.addr = {28'd0, 4'd4, 8'(idx)};
      err_exp.push_back(e);
    end
  endtask

  // Flip bits in a write-through row in the cycle after its data arrived, before its check read
  task automatic flip_write_through();
    int word;
    int bits;
    int first;
    for (int i = 0; i < WBUFS; i++) begin
      if (!(w_valid[i] && w_wthru[i] && w_arrived[i] && !w_done[i] && w_arrive_cyc[i] == cyc - 1))
        continue;
      if (!chance(k_flip)) continue;
      word = $urandom_range(0, 8);
      bits = chance(50) ? 2 : 1;
      first = $urandom_range(0, 71);
      for (int k = 0; k < bits; k++) begin
        int bit_index = (k == 0) ? first : (first + $urandom_range(1, 71)) % 72;
        if (word < 8) u_wbuf.u_data_ram.flip_bit(i, 72 * word + bit_index);
        else u_wbuf.u_strb_ram.flip_bit(i, bit_index);
      end
      n_flip_wthru++;
      begin
        err_exp_t e;
        e.code = (bits == 2) ? 4'd13 : 4'd15;
        e.addr = {28'd0, 4'd3, 8'(i)};
        err_exp.push_back(e);
      end
      // An uncorrectable row sends nothing and completes with SLVERR
      if (bits == 2) begin
        w_refused[i] = 1;
        w_done[i] = 1;
        w_bresp[i] = `AKG_RESP_SLVERR;
      end
    end
  endtask

  task automatic update_models();
    int i;
    longint line;

    // Fill commit
    if (tp_fill_cmt_valid) begin
      fill_exp_t e;
      i = tp_fill_cmt_idx;
      check(m_valid[i] && m_closed[i], $sformatf("commit of entry %0d not granted", i));
      check(ms_cmt_ntgt == m_ntgt[i] && ms_cmt_promote == m_promote[i], $sformatf(
            "ms_cmt ntgt %0d promote %0b, expected %0d %0b",
            ms_cmt_ntgt,
            ms_cmt_promote,
            m_ntgt[i],
            m_promote[i]
            ));
      e.when = cyc + 2;
      e.ntgt = m_ntgt[i];
      e.tw = m_tw[i];
      e.ts = m_ts[i];
      e.resp = m_resp[i];
      e.data = m_data[i];
      e.fetched = m_fetch[i];
      e.ue = m_flip_ue[i];
      fill_exp.push_back(e);
      n_fill++;
      if (m_ntgt[i] == 4) n_fill4++;
      if (m_resp[i] != `AKG_RESP_OKAY) n_fill_err++;
      if (!m_fetch[i]) n_direct++;
      m_valid[i] = 0;
    end

    // Grant
    if (tp_fill_grant) begin
      m_closed[ms_fill_idx] = 1;
      cmt_at.push_back(cyc + 4);
      cmt_idx_q.push_back(ms_fill_idx);
    end

    // Allocation and merge
    if (tp_ms_alloc_valid) begin
      i = tp_ms_alloc_idx;
      m_valid[i] = 1;
      n_alloc++;
      m_line[i] = tp_ms_alloc_line;
      m_way[i] = tp_ms_alloc_way;
      m_noalloc[i] = tp_ms_alloc_noalloc;
      m_fetch[i] = tp_ms_alloc_fetch;
      m_beat0[i] = 0;
      m_complete[i] = !tp_ms_alloc_fetch;
      m_closed[i] = 0;
      m_ntgt[i] = 1;
      m_tw[i] = {3'b000, tp_ms_alloc_write};
      m_ts[i] = '0;
      m_ts[i][0+:SLOT_W] = tp_ms_alloc_slot;
      m_promote[i] = 0;
      m_dirty[i] = tp_ms_alloc_write;
      m_has_read[i] = !tp_ms_alloc_write;
      m_resp[i] = `AKG_RESP_OKAY;
      if (tp_ms_alloc_fetch) fetch_order.push_back(i);
    end
    if (tp_ms_merge_valid) begin
      i = tp_ms_merge_idx;
      n_merge++;
      if (tp_fill_grant && ms_fill_idx == i) n_merge_on_grant++;
      m_tw[i][m_ntgt[i]] = tp_ms_merge_write;
      m_ts[i][m_ntgt[i]*SLOT_W+:SLOT_W] = tp_ms_merge_slot;
      m_ntgt[i]++;
      if (tp_ms_merge_write) m_dirty[i] = 1;
      else begin
        m_has_read[i] = 1;
        m_promote[i]  = 1;
      end
    end

    // Write-back allocation, data and forwards
    if (tp_wb_alloc_valid) begin
      i = tp_wb_alloc_idx;
      w_valid[i] = 1;
      w_line[i] = tp_wb_alloc_line;
      w_wthru[i] = tp_wb_alloc_wthru;
      w_slot[i] = tp_wb_alloc_slot;
      w_arrived[i] = 0;
      w_refused[i] = 0;
      w_poison[i] = 0;
      w_due[i] = cyc + $urandom_range(1, 20);
      w_aws[i] = 0;
      w_errs[i] = 0;
      w_done[i] = 0;
    end
    if (dt_wb_valid) begin
      i = dt_wb_idx;
      w_arrived[i] = 1;
      w_arrive_cyc[i] = cyc;
      w_data[i] = dt_wb_data;
      w_strb[i] = dt_wb_strb;
      w_poison[i] = dt_wb_poison;
      // A dropped eviction frees at once, and a dropped write-through completes with SLVERR
      if (dt_wb_drop) begin
        n_drop++;
        if (w_wthru[i]) begin
          w_done[i]  = 1;
          w_bresp[i] = `AKG_RESP_SLVERR;
        end else begin
          w_valid[i] = 0;
        end
      end
    end
    if (dt_wb_rd_valid) begin
      fwd_exp_t e;
      e.when = cyc + 2;
      e.data = w_data[dt_wb_rd_idx];
      fwd_exp.push_back(e);
      n_fwd++;
    end

    if (ms_fetch_valid && !wb_fetch_ready && (!m_axi_arvalid || m_axi_arready)) n_ar_held++;
    if (!ms_free_valid) n_mshr_full++;

    // Fetch address
    if (m_axi_arvalid && m_axi_arready) begin
      rd_t r;
      check(fetch_order.size() > 0 && m_axi_arid == fetch_order[0], $sformatf(
            "ARID %0d out of allocation order", m_axi_arid));
      if (fetch_order.size() > 0) void'(fetch_order.pop_front());
      i = m_axi_arid;
      line = m_axi_araddr[39:6];
      check(i < MSHRS && m_valid[i] && m_fetch[i] && line == m_line[i] && m_axi_araddr[5:0] == 0,
            $sformatf("AR for entry %0d line %h", i, line));
      check(
          m_axi_arlen == 1 && m_axi_arsize == 5 && m_axi_arburst == `AKG_BURST_INCR &&
            m_axi_arlock == 0 && m_axi_arcache == 4'b0011 && m_axi_arprot == 0 &&
            m_axi_arqos == 0,
          "AR fixed fields");
      check(!wbuf_unfinished(line) && !wr_open.exists(line), $sformatf(
            "AR for line %h passes an unfinished write", line));
      n_ar++;
      r.id   = i;
      r.line = line;
      r.data = mem_read(line);
      check(r.data == ref_read(line), $sformatf("memory line %h before fetch", line));
      r.resp0 = pick_resp(k_rerr);
      r.resp1 = pick_resp(k_rerr);
      r.beat  = 0;
      r.ready = cyc + $urandom_range(k_lat_min, k_lat_max);
      rd_q.push_back(r);
    end

    // Fetch data
    if (m_axi_rvalid && m_axi_rready) begin
      check(wb_ms_r_valid, "R beat not passed on");
      i = r_cur.id;
      if (r_cur.beat == 0) begin
        m_data[i][255:0] = r_cur.data[255:0];
        m_resp[i] = worse(m_resp[i], r_cur.resp0);
        m_beat0[i] = 1;
        r_cur.beat = 1;
      end else begin
        m_data[i][511:256] = r_cur.data[511:256];
        m_resp[i] = worse(m_resp[i], r_cur.resp1);
        m_complete[i] = 1;
        r_busy = 0;
        if (r_cur.resp0[1] || r_cur.resp1[1]) begin
          err_exp_t e;
          e.code = `AKG_ERR_FILL;
          e.addr = {r_cur.line[LINE_W-1:0], 6'b000000};
          err_exp.push_back(e);
        end
      end
    end

    // Write address
    if (m_axi_awvalid && m_axi_awready) begin
      aw_t a;
      i = m_axi_awid;
      line = m_axi_awaddr[39:6];
      check(
          i < WBUFS && w_valid[i] && w_arrived[i] && !w_refused[i] && line == w_line[i] &&
            m_axi_awaddr[5:0] == 0 && m_axi_awuser == w_poison[i],
          $sformatf("AW for entry %0d line %h", i, line));
      check(
          m_axi_awlen == 1 && m_axi_awsize == 5 && m_axi_awburst == `AKG_BURST_INCR &&
            m_axi_awlock == 0 && m_axi_awcache == 4'b0011 && m_axi_awprot == 0 &&
            m_axi_awqos == 0,
          "AW fixed fields");
      if (i < WBUFS) w_aws[i]++;
      n_aw++;
      a.id   = i;
      a.line = line;
      a.user = m_axi_awuser;
      aw_q.push_back(a);
      wr_open[line] = 1;
    end

    // Write data, paired with addresses in order
    if (m_axi_wvalid && m_axi_wready) begin
      w_beat_data.push_back(m_axi_wdata);
      w_beat_strb.push_back(m_axi_wstrb);
      w_beat_last.push_back(m_axi_wlast);
    end
    if (aw_q.size() > 0 && w_beat_data.size() >= 2) begin
      aw_t a = aw_q.pop_front();
      line_t data = {w_beat_data[1], w_beat_data[0]};
      bit [63:0] strb = {w_beat_strb[1], w_beat_strb[0]};
      b_t b;
      i = a.id;
      check(!w_beat_last[0] && w_beat_last[1], "WLAST position");
      check(strb == w_strb[i], $sformatf("WSTRB of entry %0d", i));
      check((data & strb_mask(strb)) == (w_data[i] & strb_mask(strb)), $sformatf(
            "WDATA of entry %0d", i));
      repeat (2) begin
        void'(w_beat_data.pop_front());
        void'(w_beat_strb.pop_front());
        void'(w_beat_last.pop_front());
      end
      b.id = i;
      b.line = a.line;
      b.resp = pick_resp(k_berr);
      b.ready = cyc + $urandom_range(k_lat_min, k_lat_max);
      if (!b.resp[1]) begin
        mem[a.line] = merge_bytes(mem_read(a.line), data, strb);
        mem_poison[a.line] = a.user;
      end
      b_q.push_back(b);
    end

    // Write response
    if (m_axi_bvalid && m_axi_bready) begin
      b_busy = 0;
      wr_open.delete(b_cur.line);
      if (!b_cur.resp[1])
        ref_mem[b_cur.line] = merge_bytes(ref_read(b_cur.line), w_data[b_cur.id], w_strb[b_cur.id]);
    end
    if (b_prev_valid) begin
      i = b_prev.id;
      // Flag the line in the cycle a second failure frees the entry
      check(wb_fail_valid == (!w_wthru[i] && b_prev.resp[1] && w_errs[i] != 0) &&
            (!wb_fail_valid || wb_fail_line == w_line[i]), "failed write-back flag");
      if (w_wthru[i]) begin
        w_done[i]  = 1;
        w_bresp[i] = b_prev.resp;
        check(w_aws[i] == 1, "write-through sent more than once");
        if (b_prev.resp[1]) begin
          err_exp_t e;
          e.code = `AKG_ERR_WTHRU;
          e.addr = {w_line[i], 6'b000000};
          err_exp.push_back(e);
        end
      end else if (!b_prev.resp[1]) begin
        check(w_aws[i] == w_errs[i] + 1, "eviction AW count");
        w_valid[i] = 0;
      end else if (w_errs[i] == 0) begin
        w_errs[i] = 1;
        n_retry++;
      end else begin
        err_exp_t e;
        check(w_aws[i] == 2, "eviction retried more than once");
        n_wback_err++;
        e.code = `AKG_ERR_WBACK;
        e.addr = {w_line[i], 6'b000000};
        err_exp.push_back(e);
        w_valid[i] = 0;
      end
    end

    b_prev_valid = m_axi_bvalid && m_axi_bready;
    b_prev = b_cur;

    // Write-through completion
    if (wb_dt_cmp_valid && dt_wb_cmp_ready) begin
      int found = -1;
      for (int k = 0; k < WBUFS; k++)
      if (w_valid[k] && w_wthru[k] && w_slot[k] == wb_dt_cmp_slot) found = k;
      check(found >= 0 && w_done[found] && wb_dt_cmp_resp == w_bresp[found], $sformatf(
            "completion slot %0d resp %0d", wb_dt_cmp_slot, wb_dt_cmp_resp));
      if (found >= 0) w_valid[found] = 0;
      n_wthru++;
    end

    // Error events
    if (wb_fill_err_valid) match_error(wb_fill_err_code, wb_fill_err_addr);
    if (wb_wr_err_valid) match_error(wb_wr_err_code, wb_wr_err_addr);
    if (wb_ram_err_valid) match_error(wb_ram_err_code, wb_ram_err_addr);
    if (ms_err_valid) match_error(ms_err_code, ms_err_addr);
    // The model takes an allocation or a free in the cycle it is driven, one cycle ahead of
    // the entry's register.
    check(wb_busy == w_busy_prev, $sformatf("occupied write-back entries %h, expected %h", wb_busy,
          w_busy_prev));
    w_busy_prev = w_valid_bits();
  endtask

  // Gather the model's occupied entries
  function automatic logic [WBUFS-1:0] w_valid_bits();
    for (int i = 0; i < WBUFS; i++) w_valid_bits[i] = w_valid[i];
  endfunction

  // Take an error event off the expected list
  task automatic match_error(logic [`AKG_ERR_W-1:0] code, logic [`AKG_ADDR_W-1:0] addr);
    int found = -1;
    foreach (err_exp[k]) if (found < 0 && err_exp[k].code == code && err_exp[k].addr == addr) found = k;
    check(found >= 0, $sformatf("unexpected error code %0d address %h", code, addr));
    if (found >= 0) err_exp.delete(found);
  endtask

  function automatic line_t strb_mask(bit [63:0] strb);
    line_t mask;
    for (int k = 0; k < 64; k++) mask[k*8+:8] = {8{strb[k]}};
    return mask;
  endfunction

  // Run one cycle of stimulus and checks
  task automatic step();
    @(negedge clk);
    cyc++;
    if (cyc > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cyc);
    check_outputs();
    idle_inputs();
    drive_lookup();
    drive_grant();
    drive_t4();
    drive_data();
    flip_write_through();
    drive_memory();
    #1;
    update_models();
  endtask

  // Hold reset and check that the units stay quiet
  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    reset_models();
    repeat (cycles) begin
      @(negedge clk);
      cyc++;
      idle_inputs();
      m_axi_rvalid = 1'b0;
      m_axi_bvalid = 1'b0;
      check(
          !ms_fill_valid && !ms_fetch_valid && !ms_dt_fill_valid && !ms_free_valid &&
            !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready &&
            !m_axi_bready && !wb_fetch_ready && !wb_free_valid && !wb_dt_cmp_valid &&
            !wb_fill_err_valid && !wb_wr_err_valid && !wb_ram_err_valid && !ms_err_valid,
          "valid or ready output high during reset");
      check(ms_t2_rsv == '0, "reserved ways reported during reset, with no entry open");
    end
    @(negedge clk);
    cyc++;
    rst_n = 1'b1;

    // Wait out the cycle by which the MSHR unit's own reset copy lags the port
    @(negedge clk);
    cyc++;
    idle_inputs();
    check(!ms_fill_valid && !ms_fetch_valid && !ms_dt_fill_valid && !ms_free_valid && !ms_err_valid,
          "MSHR output high in the unit's last reset cycle");
  endtask

  // Run a phase, then drain every entry
  task automatic run_phase(string name, int cycles);
    int drain = 0;
    $display("phase %s: %0d cycles", name, cycles);
    k_quiet = 0;
    repeat (cycles) step();
    k_quiet = 1;
    k_grant = 100;
    k_cmp   = 100;
    while (!(mshr_idle() && wbuf_idle() && fill_exp.size() == 0 && rd_q.size() == 0 &&
             b_q.size() == 0 && !r_busy && !b_busy)) begin
      step();
      drain++;
      if (drain > 20000) $fatal(1, "phase %s did not drain", name);
    end
    repeat (8) step();
    check(err_exp.size() == 0, $sformatf("%0d expected errors not logged", err_exp.size()));
    err_exp.delete();
    $display("phase %s: drained in %0d cycles, %0d passed, %0d failed", name, drain, passes, fails);
  endtask

  task automatic set_knobs(int lookup, int alloc, int merge, int wbuf, int grant, int ready,
                           int rerr, int berr, int lat_min, int lat_max);
    k_lookup = lookup;
    k_alloc = alloc;
    k_merge = merge;
    k_wbuf = wbuf;
    k_grant = grant;
    k_ready = ready;
    k_rerr = rerr;
    k_berr = berr;
    k_lat_min = lat_min;
    k_lat_max = lat_max;
    k_flip = 0;
    k_fwd = 30;
    k_cmp = 60;
    k_overlap = 0;
    k_full_write = 10;
  endtask

  // Compare memory with the reference
  task automatic check_memory();
    int lines = 0;
    foreach (mem[line]) begin
      check(mem[line] == ref_read(line), $sformatf("memory line %h", line));
      lines++;
    end
    $display("memory: %0d written lines compared", lines);
  endtask

  initial begin
    m_axi_rvalid = 1'b0;
    m_axi_bvalid = 1'b0;
    m_axi_rid = '0;
    m_axi_rdata = '0;
    m_axi_rresp = '0;
    m_axi_rlast = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    idle_inputs();
    set_knobs(70, 30, 30, 20, 60, 80, 0, 0, 2, 20);
    apply_reset(6);

    run_phase("basic", 3000);

    set_knobs(70, 35, 35, 30, 50, 40, 10, 15, 0, 40);
    run_phase("errors_backpressure", 4000);

    set_knobs(70, 30, 20, 40, 60, 60, 0, 10, 10, 60);
    k_overlap = 60;
    run_phase("fetch_behind_writeback", 4000);

    set_knobs(80, 60, 50, 10, 15, 90, 5, 5, 30, 90);
    k_full_write = 30;
    run_phase("full_file_merges", 4000);

    set_knobs(70, 40, 30, 30, 60, 70, 5, 10, 0, 30);
    k_flip = 30;
    run_phase("buffer_errors", 4000);

    set_knobs(70, 40, 30, 30, 60, 70, 5, 10, 0, 30);
    k_quiet = 0;
    repeat (700) step();
    $display("reset in mid-traffic at cycle %0d", cyc);
    apply_reset(5);
    run_phase("after_reset", 3000);

    check_memory();
    $display("tally: %0d allocations, %0d merges (%0d on the grant cycle), %0d fills", n_alloc,
             n_merge, n_merge_on_grant, n_fill);
    $display("tally: %0d fills with four targets, %0d with an error, %0d without a fetch", n_fill4,
             n_fill_err, n_direct);
    $display("tally: %0d AR, %0d cycles a fetch was held, %0d cycles the MSHRs were full", n_ar,
             n_ar_held, n_mshr_full);
    $display("tally: %0d AW, %0d retries, %0d failed write-backs, %0d write-through completions",
             n_aw, n_retry, n_wback_err, n_wthru);
    $display("tally: %0d forward reads", n_fwd);
    $display("tally: %0d dropped write-back data", n_drop);
    $display("tally: %0d line buffer rows and %0d write-through rows flipped", n_flip_fill,
             n_flip_wthru);
    $display("%0d passed, %0d failed", passes, fails);
    if (fails > 0) $fatal(1, "tb_miss failed");
    $finish;
  end

endmodule
