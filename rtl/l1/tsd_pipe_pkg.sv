// L1 pipeline-side definitions

package tsd_pipe_pkg;

  import tsd_pkg::*;

  // Per-thread request queue
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueW = 2;
  localparam int unsigned QueueSlots = ThreadsPerCore * QueueDepth;

  // Cycles a waiting response may lose the port before S0 leaves a bubble
  localparam int unsigned RspUrgentWait = 8;
  localparam int unsigned RspWaitW = 4;

  // Cycles from a ready local response to its answer. At most 16 responses go ahead of it
  // through the local response register: the one held, the three older slots of its thread, and
  // one of every other thread in each of four rounds. Each loses the port for at most
  // RspUrgentWait plus 7 cycles and takes it in the next. Only the checkers and benches read
  // these.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned LocalRspTakes = ThreadsPerCore * QueueDepth + 1;
  localparam int unsigned LocalRspHold = RspUrgentWait + 8;
  localparam int unsigned LocalRspBound = LocalRspTakes * LocalRspHold - 1;
  localparam int unsigned LocalRspBoundW = $clog2(LocalRspBound + 2);
  /* verilator lint_on UNUSEDPARAM */

  // Store-buffer occupancy at which a drain wins S0 outright
  localparam int unsigned SbDrainPressure = SbEntries / 2;

  // What a replayed pass waits for before it re-enters S0
  typedef enum logic [2:0] {
    WAIT_NONE      = 3'd0,
    WAIT_MSHR_FREE = 3'd1,
    WAIT_LINE      = 3'd2,
    WAIT_WB        = 3'd3,
    WAIT_SB        = 3'd4,
    WAIT_ANY       = 3'd5,
    WAIT_VICTIM    = 3'd6,
    WAIT_INSTALL   = 3'd7
  } wait_e;

  // Outcome of a pass, decided in S2
  typedef enum logic [1:0] {
    OUT_DONE   = 2'd0,
    OUT_TARGET = 2'd1,
    OUT_REPLAY = 2'd2
  } pass_out_e;

  // Kind of a pass in the pipeline
  typedef enum logic [1:0] {
    PASS_LOAD   = 2'd0,
    PASS_DRAIN  = 2'd1,
    PASS_ATOMIC = 2'd2,
    PASS_MAINT  = 2'd3
  } pass_kind_e;

  // Thread queue entry
  typedef enum logic [1:0] {
    Q_LOAD  = 2'd0,
    Q_ACK   = 2'd1,
    Q_ERR   = 2'd2,
    Q_FENCE = 2'd3
  } q_kind_e;

  typedef enum logic [2:0] {
    Q_READY = 3'd0,
    Q_WAIT  = 3'd1,
    Q_PIPE  = 3'd2,
    Q_MSHR  = 3'd3,
    Q_LOCAL = 3'd4
  } q_state_e;

  typedef struct packed {
    logic                  valid;
    q_kind_e               kind;
    q_state_e              state;
    wait_e                 wait_on;
    logic                  woken;
    logic                  decided;
    logic                  sync;
    logic                  rl;
    logic                  block;
    logic                  sb_held;
    logic                  atomic;
    logic                  lrsc;
    core_op_e              op;
    amo_fn_e               amo_fn;
    logic [ReqTagW-1:0]    tag;
    logic [PaddrW-1:0]     addr;
    logic [ByteEnW-1:0]    be;
    logic [WordW-1:0]      data;
    logic [QueueDepth-1:0] older;
    logic [QueueDepth-1:0] line_dep;
    logic [SbEntries-1:0]  sb_older;
    logic [SbW-1:0]        sb_idx;
  } q_entry_t;

  // Store-buffer entry
  typedef enum logic [1:0] {
    SB_IDLE  = 2'd0,
    SB_DRAIN = 2'd1,
    SB_WAIT  = 2'd2,
    SB_MSHR  = 2'd3
  } sb_state_e;

  typedef struct packed {
    logic                 valid;
    sb_state_e            state;
    logic [ThreadW-1:0]   thread;
    logic [WordAddrW-1:0] word;
    logic [ByteEnW-1:0]   be;
    logic [WordW-1:0]     data;
    logic                 sync;
    logic                 held;
    wait_e                wait_on;
    logic                 woken;
  } sb_entry_t;

  // Head of a thread queue offered to S0. The head's slot and the row and kind of every slot
  // come along, so that S0 checks the rows of all slots while the head is still being chosen.
  typedef struct packed {
    logic                                valid;
    logic [QueueW-1:0]                   idx;
    core_op_e                            op;
    amo_fn_e                             amo_fn;
    logic [ReqTagW-1:0]                  tag;
    logic [PaddrW-1:0]                   addr;
    logic [ByteEnW-1:0]                  be;
    logic [WordW-1:0]                    data;
    logic [QueueDepth-1:0]               pick;
    logic [QueueDepth-1:0][IndexW:0]     slot_row;
    logic [QueueDepth-1:0]               slot_load;
  } cp_cand_t;

  // Load offered to S0 in its acceptance cycle. Arriving marks a load at the port of a thread
  // that could take it, before the checks of its bytes and line, and is used to read early.
  typedef struct packed {
    logic               valid;
    logic               arriving;
    logic [ThreadW-1:0] thread;
    logic [QueueW-1:0]  idx;
    logic [ReqTagW-1:0] tag;
    logic [PaddrW-1:0]  addr;
    logic [ByteEnW-1:0] be;
  } cp_bypass_t;

  // Queue entry taken by S0. Bypass marks the load on the bypass, which is issued apart from
  // valid, thread and index because it comes late in the cycle.
  typedef struct packed {
    logic               valid;
    logic               bypass;
    logic [ThreadW-1:0] thread;
    logic [QueueW-1:0]  idx;
  } tp_issue_t;

  // S2 outcome of a queue pass
  typedef struct packed {
    logic               valid;
    logic [ThreadW-1:0] thread;
    logic [QueueW-1:0]  idx;
    pass_out_e          outcome;
    wait_e              wait_on;
  } tp_cp_result_t;

  // S3 response of a queue pass
  typedef struct packed {
    logic               valid;
    logic [QueueW-1:0]  idx;
    core_rsp_t          rsp;
  } tp_cp_rsp_t;

  // Store written into the store buffer at acceptance
  typedef struct packed {
    logic                 valid;
    logic [ThreadW-1:0]   thread;
    logic [WordAddrW-1:0] word;
    logic [ByteEnW-1:0]   be;
    logic [WordW-1:0]     data;
    logic                 no_coalesce;
    logic                 hold;
    logic                 sync;
  } sb_write_t;

  // Oldest entry of one thread offered for a drain
  typedef struct packed {
    logic                 valid;
    logic [SbW-1:0]       idx;
    logic [ThreadW-1:0]   thread;
    logic [WordAddrW-1:0] word;
    logic [ByteEnW-1:0]   be;
    logic [WordW-1:0]     data;
  } sb_drain_t;

  // S2 outcome of a drain pass
  typedef struct packed {
    logic           valid;
    logic [SbW-1:0] idx;
    pass_out_e      outcome;
    wait_e          wait_on;
  } tp_sb_result_t;

  // Store-buffer entry as the pipeline sees it for forwarding
  typedef struct packed {
    logic                 valid;
    logic                 in_mshr;
    logic [ThreadW-1:0]   thread;
    logic [WordAddrW-1:0] word;
    logic [ByteEnW-1:0]   be;
    logic [WordW-1:0]     data;
  } sb_view_t;

  // Word address and line of a word address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WordAddrW-1:0] word_of(input logic [PaddrW-1:0] addr);
    return addr[PaddrW-1:3];
  endfunction

  function automatic logic [LineAddrW-1:0] line_of_word(input logic [WordAddrW-1:0] word);
    return word[WordAddrW-1:WordSelW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // LR, SC and AMO access a naturally aligned word or doubleword
  function automatic logic be_atomic(input logic [ByteEnW-1:0] be);
    return (be == 8'hff) || (be == 8'h0f) || (be == 8'hf0);
  endfunction

  // Byte enables form a naturally aligned group of 1, 2, 4 or 8 bytes
  function automatic logic be_aligned(input logic [ByteEnW-1:0] be);
    logic ok;
    ok = 1'b0;
    for (int unsigned i = 0; i < ByteEnW; i++) begin
      if (be == ByteEnW'(1 << i)) ok = 1'b1;
    end
    for (int unsigned i = 0; i < ByteEnW; i += 2) begin
      if (be == ByteEnW'(8'h03 << i)) ok = 1'b1;
    end
    if ((be == 8'h0f) || (be == 8'hf0) || (be == 8'hff)) ok = 1'b1;
    return ok;
  endfunction

  // Line state holds readable data
  function automatic logic is_stable_valid(input line_state_e state);
    return (state == LS_S) || (state == LS_E) || (state == LS_O) || (state == LS_M);
  endfunction

  // Line state whose array copy a load may read
  function automatic logic is_readable(input line_state_e state);
    return is_stable_valid(state) || (state == LS_UPG_S) || (state == LS_UPG_O)
        || (state == LS_COPY_O) || (state == LS_COPY_I);
  endfunction

  function automatic logic is_transient(input line_state_e state);
    return (state == LS_FILL) || (state == LS_UPG_S) || (state == LS_UPG_O)
        || (state == LS_COPY_O) || (state == LS_COPY_I);
  endfunction

  // Set and bank of a word address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IndexW-1:0] set_of_word(input logic [WordAddrW-1:0] word);
    return word[WordSelW+:IndexW];
  endfunction

  function automatic logic bank_of_word(input logic [WordAddrW-1:0] word);
    return word[WordSelW-1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pass in the tag pipeline
  typedef struct packed {
    logic                 valid;
    pass_kind_e           kind;
    logic [ThreadW-1:0]   thread;
    logic [QueueW-1:0]    qidx;
    logic [SbW-1:0]       sbidx;
    logic [ReqTagW-1:0]   tag;
    logic [WordAddrW-1:0] word;
    logic [ByteEnW-1:0]   be;
    logic [WordW-1:0]     data;
    core_op_e             op;
    amo_fn_e              amo_fn;
    logic                 walk;
    logic [WayW-1:0]      way;
  } tp_pass_t;

  // Lookup results carried from S1 to S2
  typedef struct packed {
    logic                 hit;
    logic [WayW-1:0]      hit_way;
    line_state_e          hit_state;
    logic                 hit_held;
    logic                 victim_ok;
    logic [WayW-1:0]      victim_way;
    line_state_e          victim_state;
    logic [LineAddrW-1:0] victim_line;
    logic [TagRowW-1:0]   new_tag_row;
    logic                 mshr_hit;
    logic [MshrW-1:0]     mshr_idx;
    logic                 mshr_merge_ok;
    logic                 mshr_hold;
    logic                 mshr_bcast;
    logic [Mshrs-1:0]     notice_hit;
    logic                 wb_hit;
    logic [SbEntries-1:0] fwd;
    logic                 sb_pending;
    logic                 changed;
  } tp_look_t;

  // Response and row write carried from S2 to S3
  typedef struct packed {
    logic                 rsp_valid;
    core_rsp_t            rsp;
    logic [QueueW-1:0]    qidx;
    logic [WordAddrW-1:0] word;
    logic [ByteEnW-1:0]   be;
    logic                 corrected;
    logic                 uncorrectable;
    logic [CheckW-1:0]    syndrome;
    logic                 wr_valid;
    logic                 store;
    logic [WayW-1:0]      wr_way;
    logic [RowW-1:0]      row;
    logic [WordW-1:0]     old_word;
    logic                 old_poison;
    logic [WordW-1:0]     store_data;
    logic [SbW-1:0]       sbidx;
    logic [ThreadW-1:0]   thread;
    logic                 forwarded;
  } tp_s3_t;

endpackage
