// Write commit log

// Commit cycles of front write ops, filled by the commit probe bound into the slice
class akg_commit_log;
  static bit [33:0] lines[$];
  static longint unsigned cycles[$];

  // Replays of front write ops at T4
  static bit [33:0] replay_lines[$];
  static longint unsigned replay_cycles[$];

  static function void add_replay(bit [33:0] line, longint unsigned cycle);
    replay_lines.push_back(line);
    replay_cycles.push_back(cycle);
  endfunction

  static function int unsigned replays(bit [33:0] line, longint unsigned from, longint unsigned to);
    replays = 0;
    foreach (replay_lines[i]) if (replay_lines[i] == line && replay_cycles[i] >= from && replay_cycles[i] <= to) replays++;
  endfunction

  // Return the last commit of a write op of the line in the given window, or 0
  static function longint unsigned find_last(bit [33:0] line, longint unsigned from, longint unsigned to);
    find_last = 0;
    foreach (lines[i]) if (lines[i] == line && cycles[i] >= from && cycles[i] <= to) find_last = cycles[i];
  endfunction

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
