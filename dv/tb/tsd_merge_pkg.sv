// Merge observations shared by the monitors and the tests

package tsd_merge_pkg;

  import tsd_pkg::*;

  localparam int unsigned MaxTargetsSeen = 8;

  // Perform slots that carry MSHR target events, served from a line buffer
  localparam int unsigned LineBufferSlots = 2;

  function automatic bit slot_from_line_buffer(int unsigned slot);
    return slot < LineBufferSlots;
  endfunction

  // Counters of every L1, for the random tests' merge report
  longint unsigned line_buffer_events;
  longint unsigned merged_groups[MaxTargetsSeen+1];
  longint unsigned unique_turns;
  longint unsigned snarfs;
  longint unsigned over_full;

  // Line-buffer performs of each L1 and line since the last commit on the line. An entry
  // serves its targets before its install, and kills every other transaction to its line
  // until then, so a commit on the line ends the count of the entry before it. An entry that
  // snarfs may never show its request, so the commit is the only boundary seen for it.
  int unsigned targets[longint unsigned];
  longint last_target[longint unsigned];

  function automatic longint unsigned target_key(int unsigned agent, longint unsigned line);
    return (longint'(agent) << 48) | line;
  endfunction

  // Close the target count of a line when its L1 asks for the line again, or at the end
  function automatic void close_group(longint unsigned key);
    if (!targets.exists(key)) return;
    if (targets[key] > MshrTargets) begin
      over_full++;
      $display("merge: L1 %0d served %0d line-buffer targets of line 0x%0x, the last at cycle %0d",
               key >> 48, targets[key], key & 48'hffff_ffff_ffff, last_target[key]);
    end
    merged_groups[targets[key] > MaxTargetsSeen ? MaxTargetsSeen : targets[key]]++;
    targets.delete(key);
    last_target.delete(key);
  endfunction

  function automatic void count_target(longint unsigned key, longint now);
    if (targets.exists(key)) targets[key]++;
    else targets[key] = 1;
    last_target[key] = now;
  endfunction

  function automatic void close_all_groups();
    longint unsigned keys[$];
    foreach (targets[key]) keys.push_back(key);
    foreach (keys[index]) close_group(keys[index]);
  endfunction

  function automatic void clear_merge_stats();
    line_buffer_events = 0;
    foreach (merged_groups[count]) merged_groups[count] = 0;
    unique_turns = 0;
    snarfs = 0;
    over_full = 0;
    targets.delete();
    last_target.delete();
  endfunction

  function automatic longint unsigned groups_with_targets(int unsigned least);
    longint unsigned total;
    total = 0;
    foreach (merged_groups[count]) if (count >= least) total += merged_groups[count];
    return total;
  endfunction

endpackage
