// Replacement policy model
package repl_model_pkg;

  class repl_model;
    int ways;
    int groups;
    int sets;
    int cnt_bits;
    int row_bits;
    bit [63:0] row[];

    function new(int ways, int sets);
      this.ways = ways;
      this.sets = sets;
      groups = ways / 4;
      cnt_bits = (groups > 1) ? $clog2(groups) : 1;
      row_bits = 2 * ways + cnt_bits + 1;
      row = new[sets];
      foreach (row[s]) row[s] = reset_row();
    endfunction

    // Pack positions and counter, parity on top
    function bit [63:0] pack(int pos[16], int cnt);
      bit [63:0] r;
      r = 0;
      for (int w = 0; w < ways; w++) r |= 64'(pos[w] & 3) << (2 * w);
      r |= 64'(cnt) << (2 * ways);
      r[row_bits-1] = ^r;
      return r;
    endfunction

    function bit [63:0] reset_row();
      int pos[16];
      for (int w = 0; w < ways; w++) pos[w] = w % 4;
      return pack(pos, 0);
    endfunction

    // Detect a parity or permutation fault in a row
    function bit row_bad(bit [63:0] r);
      bit [63:0] used;
      used = (64'd1 << row_bits) - 1;
      if (^(r & used)) return 1;
      for (int g = 0; g < groups; g++) begin
        bit [3:0] seen;
        seen = 0;
        for (int i = 0; i < 4; i++) seen[(r>>(2*(4*g+i)))&3] = 1;
        if (seen != 4'hf) return 1;
      end
      return 0;
    endfunction

    // State an op sees, with the reset applied to a faulty row
    function void view(int set, output int pos[16], output int cnt, output bit err);
      bit [63:0] r;
      err = row_bad(row[set]);
      r   = err ? reset_row() : row[set];
      for (int w = 0; w < ways; w++) pos[w] = (r >> (2 * w)) & 3;
      cnt = (r >> (2 * ways)) & (groups - 1);
    endfunction

    // Pick the victim: first open group from the counter, its bottom way
    function void victim(int set, bit [15:0] mask, bit [15:0] rsv, output bit found, output int way,
                         output int group, output bit err);
      int pos [16];
      int cnt;
      view(set, pos, cnt, err);
      found = 0;
      way   = 0;
      group = 0;
      for (int k = 0; k < groups && !found; k++) begin
        int g;
        g = (cnt + k) % groups;
        for (int i = 0; i < 4; i++) begin
          if (pos[4*g+i] == 0 && mask[g] && !rsv[4*g+i]) begin
            found = 1;
            way   = 4 * g + i;
            group = g;
          end
        end
      end
    endfunction

    // Apply a committed update
    function void commit(int set, bit promote, int way, bit alloc, int group);
      int pos [16];
      int cnt;
      bit err;
      view(set, pos, cnt, err);
      if (promote && pos[way] < 3) begin
        for (int i = 0; i < 4; i++) begin
          int other;
          other = 4 * (way / 4) + i;
          if (pos[other] == pos[way] + 1) begin
            pos[other] = pos[way];
            pos[way]   = pos[way] + 1;
            break;
          end
        end
      end
      if (alloc) cnt = (group + 1) % groups;
      row[set] = pack(pos, cnt);
    endfunction

    function int bottom_of(int set, int group);
      int pos [16];
      int cnt;
      bit err;
      view(set, pos, cnt, err);
      for (int i = 0; i < 4; i++) if (pos[4*group+i] == 0) return 4 * group + i;
      return 4 * group;
    endfunction
  endclass

endpackage
