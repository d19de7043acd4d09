// L1 internal definitions

package tsd_l1_pkg;

  import tsd_pkg::*;

  localparam int unsigned RowSelW = 2;
  localparam int unsigned PendWrites = 5;
  localparam int unsigned SeqW = 5;

  // MSHR request kind and bus phase
  typedef enum logic [2:0] {
    MREQ_SHARED  = 3'd0,
    MREQ_UNIQUE  = 3'd1,
    MREQ_UPGRADE = 3'd2,
    MREQ_ZERO    = 3'd3,
    MREQ_CLEAN   = 3'd4,
    MREQ_FLUSH   = 3'd5,
    MREQ_INVAL   = 3'd6
  } mshr_req_e;

  // Requests of cbo.clean, cbo.flush and cbo.inval, which move no line into this cache
  function automatic logic req_is_cbo(input mshr_req_e req);
    return (req == MREQ_CLEAN) || (req == MREQ_FLUSH) || (req == MREQ_INVAL);
  endfunction

  typedef enum logic [2:0] {
    MPH_IDLE    = 3'd0,
    MPH_WAIT    = 3'd1,
    MPH_BCAST   = 3'd2,
    MPH_ORDERED = 3'd3,
    MPH_SNARF   = 3'd4,
    MPH_SERVE   = 3'd5,
    MPH_INSTALL = 3'd6
  } mshr_phase_e;

  // Target kinds held by an MSHR
  typedef enum logic [2:0] {
    TGT_LOAD  = 3'd0,
    TGT_STORE = 3'd1,
    TGT_AMO   = 3'd2,
    TGT_LR    = 3'd3,
    TGT_SC    = 3'd4,
    TGT_CBO   = 3'd5,
    TGT_MAINT = 3'd6
  } target_kind_e;

  typedef struct packed {
    target_kind_e         kind;
    logic [ThreadW-1:0]   thread;
    logic [ReqTagW-1:0]   tag;
    logic [WordSelW-1:0]  word;
    logic [ByteEnW-1:0]   be;
    logic [WordW-1:0]     data;
    amo_fn_e              amo_fn;
    logic [SbW-1:0]       sb_idx;
  } mshr_target_t;

  // Data array pipeline port: read in S0, way select in S1, row out in S2, write in S3
  typedef struct packed {
    logic              valid;
    logic              bank;
    logic [IndexW-1:0] set;
  } da_rd_t;

  typedef struct packed {
    logic               valid;
    logic [WayW-1:0]    way;
    logic [RowSelW-1:0] word;
  } da_sel_t;

  typedef struct packed {
    logic            valid;
    logic [RowW-1:0] row;
    logic [WordW-1:0] word;
    logic            corrected;
    logic            uncorrectable;
    logic [CheckW-1:0] syndrome;
  } da_out_t;

  typedef struct packed {
    logic              valid;
    logic              bank;
    logic [IndexW-1:0] set;
    logic [WayW-1:0]   way;
    logic [RowW-1:0]   row;
  } da_wr_t;

  // Data array side port, one per bank, for fills, copy-outs, supplies and scrub writes
  typedef struct packed {
    logic                 valid;
    logic                 write;
    logic [TagW-1:0]      tag;
    logic [IndexW-1:0]    set;
    logic [WayW-1:0]      way;
    logic [BeatW-1:0]     data;
    logic [BeatWords-1:0] poison;
  } da_side_req_t;

  typedef struct packed {
    logic                 valid;
    logic [BeatW-1:0]     data;
    logic [BeatWords-1:0] poison;
    logic                 corrected;
  } da_side_rsp_t;

  // S1 lookup of the MSHRs and writeback entries
  typedef struct packed {
    logic                      mshr_hit;
    logic [MshrW-1:0]          mshr_idx;
    logic                      mshr_merge_ok;
    logic                      mshr_committed;
    logic                      mshr_bcast;
    logic [ThreadsPerCore-1:0] mshr_load_threads;
    logic [Mshrs-1:0]          notice_hit;
    logic                      wb_hit;
  } l1_lookup_t;

  // S2 miss allocation, or with merge set a target added to the MSHR that mshr_idx names. A
  // miss that evicts a clean line carries it as its notice, and clears the notices of other
  // MSHRs on its own line.
  typedef struct packed {
    logic                 valid;
    logic                 merge;
    logic [MshrW-1:0]     mshr_idx;
    logic [LineAddrW-1:0] line;
    logic [WayW-1:0]      way;
    mshr_req_e            req;
    mshr_target_t         target;
    logic                 notice_valid;
    logic [LineAddrW-1:0] notice_line;
    logic [Mshrs-1:0]     notice_clear;
  } l1_alloc_t;

  // S2 dirty victim handed to the writeback buffer
  typedef struct packed {
    logic                 valid;
    logic [LineAddrW-1:0] line;
    logic [WayW-1:0]      way;
    line_state_e          state;
  } l1_victim_t;

  // Line-state write from a fill or a snoop
  typedef struct packed {
    logic              valid;
    logic [IndexW-1:0] set;
    logic [WayW-1:0]   way;
    line_state_e       state;
  } l1_state_wr_t;

  // Line of an MSHR that leaves the line in its way, so the way is no victim
  typedef struct packed {
    logic                 valid;
    logic [LineAddrW-1:0] line;
  } l1_mshr_line_t;

  // Tag row write, the same row to both copies
  typedef struct packed {
    logic              valid;
    logic [IndexW-1:0] set;
    logic [TagRowW-1:0] row;
  } l1_tag_wr_t;

  // Line in the snoop window that this cache did not kill itself
  typedef struct packed {
    logic                 valid;
    logic [LineAddrW-1:0] line;
  } l1_window_t;

  // Row write pending in S1 to S3 or in the atomic stages
  typedef struct packed {
    logic              valid;
    logic              bank;
    logic [IndexW-1:0] set;
    logic [WayW-1:0]   way;
  } l1_pend_wr_t;

  // Store-buffer entry finished by an MSHR
  typedef struct packed {
    logic               valid;
    logic [SbW-1:0]     idx;
    logic [ThreadW-1:0] thread;
    logic               err;
  } l1_sb_done_t;

  // Replay wakeups
  typedef struct packed {
    logic                 mshr_free;
    logic                 wb_free;
    logic                 line_valid;
    logic [LineAddrW-1:0] line;
  } l1_wake_t;

  // MSHR whose line installs in this cycle
  typedef struct packed {
    logic                 valid;
    logic [MshrW-1:0]     idx;
    logic [LineAddrW-1:0] line;
  } l1_install_t;

endpackage
