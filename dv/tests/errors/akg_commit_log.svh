// Write commit log

// Commit cycles of front write ops, filled by the commit probe bound into the slice
class akg_commit_log;
  static bit [33:0] lines[$];
  static longint unsigned cycles[$];

  static function void add(bit [33:0] line, longint unsigned cycle);
    lines.push_back(line);
    cycles.push_back(cycle);
  endfunction

  // Return the first commit of a write op of the line in the given window, or 0
  static function longint unsigned find(bit [33:0] line, longint unsigned from, longint unsigned to);
    foreach (lines[i]) if (lines[i] == line && cycles[i] >= from && cycles[i] <= to) return cycles[i];
    return 0;
  endfunction
endclass
