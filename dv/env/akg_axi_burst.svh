// AXI burst record and address arithmetic

typedef enum int {
  BAD_NONE,
  BAD_CROSS_4K,
  BAD_WRAP_LEN,
  BAD_WRAP_ALIGN,
  BAD_BURST_RSVD,
  BAD_OVERSIZE,
  BAD_FIXED_LONG,
  BAD_WLAST_EARLY,
  BAD_WLAST_LATE,
  BAD_PART,
  BAD_STASH_PART
} akg_bad_e;

localparam bit [1:0] RESP_OKAY = 2'b00;
localparam bit [1:0] RESP_EXOKAY = 2'b01;
localparam bit [1:0] RESP_SLVERR = 2'b10;
localparam bit [1:0] RESP_DECERR = 2'b11;

localparam bit [1:0] BURST_FIXED = 2'b00;
localparam bit [1:0] BURST_INCR = 2'b01;
localparam bit [1:0] BURST_WRAP = 2'b10;

class akg_axi_burst;
  bit write;
  bit [7:0] id;
  bit [39:0] addr;
  bit [7:0] len;
  bit [2:0] size;
  bit [1:0] burst;
  bit [4:0] user;
  akg_bad_e bad = BAD_NONE;

  bit [255:0] wdata[$];
  bit [31:0] wstrb[$];
  bit wlast[$];

  bit [255:0] rdata[$];
  bit [1:0] rresp[$];
  longint unsigned beat_cycle[$];
  bit [1:0] bresp;

  longint unsigned present_cycle;
  longint unsigned data_present_cycle;
  longint unsigned addr_cycle;
  longint unsigned data_cycle;
  longint unsigned done_cycle;
  bit accepted;
  bit done;
  int unsigned serial;

  // Reference model state
  bit [7:0] wbyte[bit [39:0]];
  bit [33:0] line_list[$];
  bit data_complete;
  bit resolved;
  bit applied;
  bit uncertain;
  bit late;
  bit uncorrectable[$];

  static int unsigned next_serial = 0;

  function new();
    serial = next_serial++;
  endfunction

  function int unsigned beats();
    return int'(len) + 1;
  endfunction

  function int unsigned nbytes();
    return 1 << size;
  endfunction

  // Return the address of beat i as the AXI rules give it
  function bit [39:0] beat_addr(int unsigned i);
    bit [39:0] aligned;
    bit [39:0] total;
    bit [39:0] boundary;
    bit [39:0] next;
    aligned = (addr >> size) << size;
    if (burst == BURST_FIXED) return addr;
    if (i == 0) return addr;
    next = aligned + 40'(i) * 40'(nbytes());
    if (burst == BURST_WRAP) begin
      total = 40'(nbytes()) * 40'(beats());
      boundary = (addr / total) * total;
      if (next >= boundary + total) next -= total;
    end
    return next;
  endfunction

  // Return the byte lanes that beat i carries
  function void lanes(int unsigned i, output int unsigned low, output int unsigned high);
    bit [39:0] a;
    bit [39:0] aligned;
    a = beat_addr(i);
    aligned = (a >> size) << size;
    low = a[4:0];
    high = int'(aligned[4:0]) + nbytes() - 1;
    if (high > 31) high = 31;
  endfunction

  function bit crosses_4k();
    bit [39:0] aligned;
    bit [39:0] last;
    if (burst != BURST_INCR) return 0;
    aligned = (addr >> size) << size;
    last = aligned + 40'(beats()) * 40'(nbytes()) - 1;
    return addr[39:12] != last[39:12];
  endfunction

  // Return why the address phase is malformed, or BAD_NONE
  function akg_bad_e check_addr(int unsigned parts);
    if (burst == 2'b11) return BAD_BURST_RSVD;
    if (size > 5) return BAD_OVERSIZE;
    if (burst == BURST_WRAP && !(len == 1 || len == 3 || len == 7 || len == 15)) return BAD_WRAP_LEN;
    if (burst == BURST_WRAP && ((addr >> size) << size) != addr) return BAD_WRAP_ALIGN;
    if (burst == BURST_FIXED && len > 15) return BAD_FIXED_LONG;
    if (crosses_4k()) return BAD_CROSS_4K;
    if (int'(user[1:0]) >= parts) return BAD_PART;
    if (write && user[2] && int'(user[4:3]) >= parts) return BAD_STASH_PART;
    return BAD_NONE;
  endfunction

  // Return why the write data, which ends at WLAST, is malformed
  function akg_bad_e check_wlast();
    if (wlast.size() < beats()) return BAD_WLAST_EARLY;
    if (wlast.size() > beats()) return BAD_WLAST_LATE;
    return BAD_NONE;
  endfunction

  function bit data_known();
    return data_complete;
  endfunction

  // Return every 64-byte line the burst touches
  function void lines(ref bit [33:0] result[$]);
    bit [33:0] line;
    bit seen[bit [33:0]];
    result.delete();
    if (size > 5) begin
      result.push_back(addr[39:6]);
      return;
    end
    for (int unsigned i = 0; i < beats(); i++) begin
      line = beat_addr(i) >> 6;
      if (!seen.exists(line)) begin
        seen[line] = 1;
        result.push_back(line);
      end
    end
  endfunction

  function string describe();
    return $sformatf("%s id=%02h addr=%010h len=%0d size=%0d burst=%0d user=%02h%s", write ? "WR" : "RD", id,
                     addr, len, size, burst, user, bad == BAD_NONE ? "" : $sformatf(" bad=%s", bad.name()));
  endfunction
endclass

// Fill a write's data and strobes inside the lanes of every beat
function automatic void akg_fill_write(akg_axi_burst b, int unsigned strobe_pct = 100);
  int unsigned low;
  int unsigned high;
  bit [255:0] data;
  bit [31:0] strb;
  b.wdata.delete();
  b.wstrb.delete();
  b.wlast.delete();
  for (int unsigned i = 0; i < b.beats(); i++) begin
    for (int w = 0; w < 8; w++) data[w*32+:32] = $urandom;
    strb = 0;
    if (b.size <= 5) begin
      b.lanes(i, low, high);
      for (int unsigned k = low; k <= high; k++) strb[k] = ($urandom_range(99) < strobe_pct);
    end else strb = '1;
    b.wdata.push_back(data);
    b.wstrb.push_back(strb);
    b.wlast.push_back(i == b.len);
  end
endfunction

// Give every line a known value before its first write
function automatic bit [511:0] akg_initial_line(bit [33:0] line);
  bit [511:0] value;
  bit [31:0] x;
  x = line[31:0] ^ {line[33:32], 30'h2545F491};
  for (int w = 0; w < 16; w++) begin
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    x += 32'h9E3779B9;
    value[w*32+:32] = x;
  end
  return value;
endfunction
