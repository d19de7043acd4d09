// Merge observations shared by the monitors and the tests

package tsd_merge_pkg;

  import tsd_pkg::*;

  localparam int unsigned MaxTargetsSeen = 8;

  // Line-buffer source of a perform event. The perform record does not yet say where a load
  // bound its value, so no event counts as a line-buffer target until it does.
  function automatic bit perf_from_line_buffer(perf_event_t perf);
    return 1'b0;
  endfunction

  function automatic int perf_mshr(perf_event_t perf);
    return -1;
  endfunction

  // Counters of every L1, for the random tests' merge report
  longint unsigned line_buffer_events;
  longint unsigned merged_groups[MaxTargetsSeen+1];
  longint unsigned unique_turns;
  longint unsigned snarfs;
  longint unsigned over_full;

  function automatic void clear_merge_stats();
    line_buffer_events = 0;
    foreach (merged_groups[count]) merged_groups[count] = 0;
    unique_turns = 0;
    snarfs = 0;
    over_full = 0;
  endfunction

  function automatic longint unsigned groups_with_targets(int unsigned least);
    longint unsigned total;
    total = 0;
    foreach (merged_groups[count]) if (count >= least) total += merged_groups[count];
    return total;
  endfunction

endpackage
