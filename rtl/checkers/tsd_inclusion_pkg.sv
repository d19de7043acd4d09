// Inclusion checker state

package tsd_inclusion_pkg;

  import tsd_pkg::*;
  import tsd_l2_pkg::*;

  // Lines each L1 holds, as of the last falling clock edge
  bit                   l1_holds[MaxCores][Sets][Ways];
  logic [LineAddrW-1:0] l1_line [MaxCores][Sets][Ways];

  // Lines that an L1 took since the bank of the line last looked, per bank
  typedef struct {
    int unsigned          core;
    logic [LineAddrW-1:0] line;
  } taken_t;

  taken_t taken[L2Banks][$];

  // Checks made, for the summary
  longint unsigned taken_checks;
  longint unsigned drop_checks;
  longint unsigned release_checks;

  // Line states that hold the line's data in the cache
  function automatic bit holds_data(input line_state_e state);
    return (state == LS_S) || (state == LS_E) || (state == LS_O) || (state == LS_M) ||
           (state == LS_UPG_S) || (state == LS_UPG_O) || (state == LS_COPY_O);
  endfunction

  // Every L1 that holds a line, one bit per core
  function automatic logic [MaxCores-1:0] holders_of(input logic [LineAddrW-1:0] line);
    logic [IndexW-1:0]   set;
    logic [MaxCores-1:0] cores;
    set   = line[IndexW-1:0];
    cores = '0;
    for (int core = 0; core < MaxCores; core++) begin
      for (int way = 0; way < Ways; way++) begin
        if (l1_holds[core][set][way] && (l1_line[core][set][way] == line)) cores[core] = 1'b1;
      end
    end
    return cores;
  endfunction

  // Forget every L1 line of one core, at its reset
  function automatic void clear_core(input int unsigned core);
    for (int set = 0; set < Sets; set++) begin
      for (int way = 0; way < Ways; way++) begin
        l1_holds[core][set][way] = 1'b0;
      end
    end
  endfunction

endpackage
