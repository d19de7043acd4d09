// Atomics unit definitions

package tsd_atomics_pkg;

  import tsd_pkg::*;
  import tsd_pipe_pkg::*;

  // Stages after S2: A1 computes, A2 writes and responds
  localparam int unsigned AtomicStages = 2;
  localparam int unsigned StageA1 = 0;
  localparam int unsigned StageA2 = 1;

  localparam int unsigned WindowCountW = 16;

  typedef enum logic [1:0] {
    AU_AMO = 2'd0,
    AU_LR  = 2'd1,
    AU_SC  = 2'd2
  } au_kind_e;

  // Atomic pass leaving S2, or an atomic MSHR target served from its line buffer
  typedef struct packed {
    logic                 valid;
    au_kind_e             kind;
    amo_fn_e              amo_fn;
    logic                 sc_fail;
    logic [MshrW-1:0]     mshr;
    logic [ThreadW-1:0]   thread;
    logic [QueueW-1:0]    qidx;
    logic [ReqTagW-1:0]   tag;
    logic [WordAddrW-1:0] word;
    logic [WayW-1:0]      way;
    logic [ByteEnW-1:0]   be;
    logic [WordW-1:0]     operand;
    logic [WordW-1:0]     old_word;
    logic                 old_poison;
    logic [RowW-1:0]      row;
  } au_op_t;

  // Reservation and window lookup of the pass in S2
  typedef struct packed {
    logic [ThreadW-1:0]   thread;
    logic [LineAddrW-1:0] line;
  } au_lookup_t;

  typedef struct packed {
    logic resv;
    logic other_window;
  } au_lookup_rsp_t;

  // Line protected by a thread's window, open or opening
  typedef struct packed {
    logic                 valid;
    logic [LineAddrW-1:0] line;
    logic [WayW-1:0]      way;
  } au_protect_t;

  // Event on one line
  typedef struct packed {
    logic                 valid;
    logic [LineAddrW-1:0] line;
  } au_line_t;

  // Write-class request of one thread done (wrote set) or replayed on a line
  typedef struct packed {
    logic                 valid;
    logic [ThreadW-1:0]   thread;
    logic                 wrote;
    logic [LineAddrW-1:0] line;
  } au_write_t;

  // LR answered by its MSHR with a fill error, which never reaches the atomic stages
  typedef struct packed {
    logic                 valid;
    logic [ThreadW-1:0]   thread;
    logic [LineAddrW-1:0] line;
  } au_lr_end_t;

  // Request accepted at the core port
  typedef struct packed {
    logic               valid;
    logic [ThreadW-1:0] thread;
    logic [ReqTagW-1:0] tag;
    core_op_e           op;
  } au_req_t;

  // Response from A2; a pass from S2 names its queue slot. Staged marks a pass in A2 before
  // hazard rule 3 may drop it, which comes late in the cycle.
  typedef struct packed {
    logic              valid;
    logic              staged;
    logic              from_mshr;
    logic [QueueW-1:0] idx;
    core_rsp_t         rsp;
  } au_rsp_t;

  // Pass dropped in A1 or A2 by hazard rule 3
  typedef struct packed {
    logic               valid;
    logic [ThreadW-1:0] thread;
    logic [QueueW-1:0]  idx;
  } au_replay_t;

  // New word for the MSHR line buffer
  typedef struct packed {
    logic                valid;
    logic                write;
    logic [WordSelW-1:0] word;
    logic [WordW-1:0]    data;
    logic                poison;
  } au_mf_result_t;

  // Atomic finished in A2, as the reservation and window state sees it
  typedef struct packed {
    logic                 valid;
    au_kind_e             kind;
    logic [ThreadW-1:0]   thread;
    logic [LineAddrW-1:0] line;
    logic [WayW-1:0]      way;
    logic                 set_resv;
    logic                 open;
  } au_done_t;

  // Window about to open, held in A1 or A2
  typedef struct packed {
    logic                 valid;
    logic [ThreadW-1:0]   thread;
    logic [LineAddrW-1:0] line;
    logic [WayW-1:0]      way;
  } au_opening_t;

  // Another thread's write to the line ends a reservation
  function automatic logic write_clears(input au_write_t event_in,
                                        input logic [ThreadW-1:0] thread,
                                        input logic [LineAddrW-1:0] line);
    return event_in.valid && event_in.wrote && (event_in.thread != thread)
        && (event_in.line == line);
  endfunction

  function automatic logic line_hits(input au_line_t event_in,
                                     input logic [LineAddrW-1:0] line);
    return event_in.valid && (event_in.line == line);
  endfunction

endpackage
