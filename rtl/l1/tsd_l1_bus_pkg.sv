// L1 bus-side definitions

package tsd_l1_bus_pkg;

  import tsd_pkg::*;

  // Each unit uses only some of these sizes
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned BusEntries = Mshrs + WbVictims;
  localparam int unsigned WaitLimit = 8;
  localparam int unsigned WaitW = 4;
  /* verilator lint_on UNUSEDPARAM */

  // Cycles after a notice is cleared in which a grant can still carry it. The port registers
  // the request, and the fabric broadcasts it as it was two cycles before the grant (A1).
  localparam int unsigned NoticeLag = 3;
  localparam int unsigned NoticeLagW = 2;

  // Bus request wanted by one MSHR or victim entry, with the MSHR's clean-eviction notice
  typedef struct packed {
    logic                 valid;
    bus_cmd_e             cmd;
    logic [LineAddrW-1:0] line;
    logic                 victim_valid;
    logic [LineAddrW-1:0] victim_line;
  } entry_req_t;

  // MSHR file answer to the broadcast in snoop stage 1
  typedef struct packed {
    logic kill;
    logic shared;
  } mshr_snoop_t;

  // Writeback buffer answer to the broadcast in snoop stage 1
  typedef struct packed {
    logic kill;
    logic owner;
    logic shared;
  } wb_snoop_t;

  // Copy of a line into the supply entry, started at commit
  typedef struct packed {
    logic                 valid;
    logic [LineAddrW-1:0] line;
    logic [WayW-1:0]      way;
    logic [TxnIdW-1:0]    tid;
  } supply_start_t;

  // Row pair that a copy-out has not read yet
  typedef struct packed {
    logic              valid;
    logic [IndexW-1:0] set;
    logic [WayW-1:0]   way;
  } copy_pend_t;

  // MSHR control state
  typedef struct packed {
    logic                       valid;
    logic [LineAddrW-1:0]       line;
    logic [WayW-1:0]            way;
    tsd_l1_pkg::mshr_req_e      req;
    tsd_l1_pkg::mshr_phase_e    phase;
    logic [TxnIdW-1:0]          tid;
    logic                       snarf_pend;
    logic [TxnIdW-1:0]          snarf_tid;
    logic                       notice_valid;
    logic [LineAddrW-1:0]       notice_line;
    logic                       shared;
    logic                       owner;
    logic                       err;
    logic [BeatsPerLine-1:0]    half;
    logic [Banks-1:0]           rd_sent;
    logic [Banks-1:0]           wr_done;
  } mshr_entry_t;

  // Victim phases: waiting to write back, in the window, ordered, and given away
  typedef enum logic [1:0] {
    VPH_WAIT    = 2'd0,
    VPH_BCAST   = 2'd1,
    VPH_ORDERED = 2'd2,
    VPH_GIVE    = 2'd3
  } victim_phase_e;

  // Writeback entry control; the supply entry uses valid, set, way, the row flags and the job
  typedef struct packed {
    logic                 valid;
    logic [LineAddrW-1:0] line;
    logic [WayW-1:0]      way;
    victim_phase_e        phase;
    logic [TxnIdW-1:0]    tid;
    logic [Banks-1:0]     rd_sent;
    logic [Banks-1:0]     rd_done;
    logic                 job;
    logic [TxnIdW-1:0]    job_tid;
  } wb_entry_t;

  // Commands that take a copy away from every other cache
  function automatic logic cmd_invalidates(input bus_cmd_e cmd);
    return (cmd == CMD_READ_UNIQUE) || (cmd == CMD_UPGRADE) || (cmd == CMD_MAKE_UNIQUE) ||
           (cmd == CMD_CLEAN_INVALID) || (cmd == CMD_MAKE_INVALID) ||
           (cmd == CMD_BACK_INVALIDATE);
  endfunction

  // Commands that an owner answers with the line
  function automatic logic cmd_wants_data(input bus_cmd_e cmd);
    return (cmd == CMD_READ_SHARED) || (cmd == CMD_READ_UNIQUE) ||
           (cmd == CMD_CLEAN_SHARED) || (cmd == CMD_CLEAN_INVALID) ||
           (cmd == CMD_BACK_INVALIDATE);
  endfunction

endpackage
