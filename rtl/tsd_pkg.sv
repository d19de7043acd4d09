// Tsodilo-L1D shared definitions

package tsd_pkg;

  // Cluster
  localparam int unsigned MaxCores = 8;
  localparam int unsigned ThreadsPerCore = 4;
  localparam int unsigned ThreadW = 2;
  localparam int unsigned ReqTagW = 3;

  // Addresses and words
  localparam int unsigned PaddrW = 40;
  localparam int unsigned WordW = 64;
  localparam int unsigned ByteEnW = 8;
  localparam int unsigned WordAddrW = PaddrW - 3;

  // L1 geometry
  localparam int unsigned LineBytes = 64;
  localparam int unsigned OffsetW = 6;
  localparam int unsigned Sets = 128;
  localparam int unsigned IndexW = 7;
  localparam int unsigned Ways = 4;
  localparam int unsigned WayW = 2;
  localparam int unsigned TagW = PaddrW - IndexW - OffsetW;
  localparam int unsigned LineAddrW = PaddrW - OffsetW;
  localparam int unsigned WordsPerLine = 8;
  localparam int unsigned WordSelW = 3;
  localparam int unsigned Banks = 2;
  localparam int unsigned WordsPerRow = 4;
  localparam int unsigned CheckW = 8;
  localparam int unsigned CodeW = WordW + CheckW;
  localparam int unsigned RowW = WordsPerRow * CodeW;
  localparam int unsigned TagRowW = Ways * TagW;

  // L1 queues. A layout run can build a unit with fewer MSHRs by defining TSD_LAYOUT_MSHRS.
`ifdef TSD_LAYOUT_MSHRS
  localparam int unsigned Mshrs = `TSD_LAYOUT_MSHRS;
  localparam int unsigned MshrW = $clog2(Mshrs);
`else
  localparam int unsigned Mshrs = 8;
  localparam int unsigned MshrW = 3;
`endif
  localparam int unsigned MshrTargets = 4;
  localparam int unsigned SbEntries = 8;
  localparam int unsigned SbW = 3;
  localparam int unsigned WbVictims = 4;
  localparam int unsigned WbEntries = WbVictims + 1;
  localparam int unsigned WbW = 3;
  localparam int unsigned WbSupplyEntry = WbVictims;

  // Bus
  localparam int unsigned TxnIds = 64;
  localparam int unsigned TxnIdW = 6;
  localparam int unsigned BeatW = 256;
  localparam int unsigned BeatWords = 4;
  localparam int unsigned BeatsPerLine = 2;
  localparam int unsigned AgentW = 4;
  localparam int unsigned MemAgent = 8;
  localparam int unsigned SrcTagW = 4;
  localparam int unsigned SnoopWindow = 5;

  // Requester-local entry numbers carried as the source tag
  localparam int unsigned SrcTagMshrBase = 0;
  localparam int unsigned SrcTagWbBase = 8;

  // Perform record
  localparam int unsigned PerfSlots = 4;

  // AXI4 memory port
  localparam int unsigned AxiIdW = 5;
  localparam int unsigned AxiAddrW = PaddrW;
  localparam int unsigned AxiDataW = 256;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiUserW = 4;
  localparam int unsigned AxiRespW = 2;

  // AXI response codes
  localparam logic [AxiRespW-1:0] AxiRespOkay   = 2'b00;
  localparam logic [AxiRespW-1:0] AxiRespSlverr = 2'b10;
  localparam logic [AxiRespW-1:0] AxiRespDecerr = 2'b11;

  // AXI burst attributes of a line
  localparam logic [7:0] AxiLenLine     = 8'd1;
  localparam logic [2:0] AxiSizeBeat    = 3'd5;
  localparam logic [1:0] AxiBurstIncr   = 2'b01;
  localparam logic [3:0] AxiCacheNormal = 4'b0011;
  localparam logic [2:0] AxiProtData    = 3'b000;

  // AXI4 address channel, the same for writes and reads
  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic                lock;
    logic [3:0]          cache;
    logic [2:0]          prot;
    logic [3:0]          qos;
  } axi_ax_t;

  // AXI4 write data channel, WUSER carries one poison bit per 64-bit word
  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
    logic [AxiUserW-1:0] user;
  } axi_w_t;

  // AXI4 write response channel
  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiRespW-1:0] resp;
  } axi_b_t;

  // AXI4 read data channel, RUSER carries one poison bit per 64-bit word
  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiDataW-1:0] data;
    logic [AxiRespW-1:0] resp;
    logic                last;
    logic [AxiUserW-1:0] user;
  } axi_r_t;

  // AXI4 master request: what the master drives
  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  // AXI4 master response: what the slave drives
  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

  // APB register port
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // Build selection
  typedef enum logic {
    BUILD_BUS_ONLY = 1'b0,
    BUILD_L2       = 1'b1
  } build_e;

  // Core request operations
  typedef enum logic [3:0] {
    OP_LOAD      = 4'd0,
    OP_STORE     = 4'd1,
    OP_LR        = 4'd2,
    OP_SC        = 4'd3,
    OP_AMO       = 4'd4,
    OP_CBO_CLEAN = 4'd5,
    OP_CBO_FLUSH = 4'd6,
    OP_CBO_INVAL = 4'd7,
    OP_CBO_ZERO  = 4'd8,
    OP_FENCE     = 4'd9
  } core_op_e;

  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_XOR  = 4'd2,
    AMO_AND  = 4'd3,
    AMO_OR   = 4'd4,
    AMO_MIN  = 4'd5,
    AMO_MAX  = 4'd6,
    AMO_MINU = 4'd7,
    AMO_MAXU = 4'd8
  } amo_fn_e;

  // Fence set bits, in the RISC-V order
  localparam int unsigned FenceI = 3;
  localparam int unsigned FenceO = 2;
  localparam int unsigned FenceR = 1;
  localparam int unsigned FenceW = 0;

  typedef enum logic [1:0] {
    RSP_OKAY   = 2'd0,
    RSP_ERROR  = 2'd1,
    RSP_POISON = 2'd2
  } rsp_status_e;

  // Core request, qualified by its own valid and the thread's ready
  typedef struct packed {
    logic [ThreadW-1:0] thread;
    logic [ReqTagW-1:0] tag;
    core_op_e           op;
    amo_fn_e            amo_fn;
    logic               aq;
    logic               rl;
    logic [3:0]         fence_pred;
    logic [3:0]         fence_succ;
    logic [PaddrW-1:0]  addr;
    logic [ByteEnW-1:0] be;
    logic [WordW-1:0]   data;
  } core_req_t;

  // Core response, one per cycle, no backpressure
  typedef struct packed {
    logic [ThreadW-1:0] thread;
    logic [ReqTagW-1:0] tag;
    logic [WordW-1:0]   data;
    rsp_status_e        status;
  } core_rsp_t;

  // Stable and transient line states
  typedef enum logic [3:0] {
    LS_I      = 4'd0,
    LS_S      = 4'd1,
    LS_E      = 4'd2,
    LS_O      = 4'd3,
    LS_M      = 4'd4,
    LS_FILL   = 4'd5,
    LS_UPG_S  = 4'd6,
    LS_UPG_O  = 4'd7,
    LS_COPY_O = 4'd8,
    LS_COPY_I = 4'd9
  } line_state_e;

  // Bus transactions
  typedef enum logic [3:0] {
    CMD_READ_SHARED     = 4'd0,
    CMD_READ_UNIQUE     = 4'd1,
    CMD_UPGRADE         = 4'd2,
    CMD_MAKE_UNIQUE     = 4'd3,
    CMD_WRITE_BACK      = 4'd4,
    CMD_CLEAN_SHARED    = 4'd5,
    CMD_CLEAN_INVALID   = 4'd6,
    CMD_MAKE_INVALID    = 4'd7,
    CMD_BACK_INVALIDATE = 4'd8
  } bus_cmd_e;

  // Agent request to the fabric. It is held until the grant, which comes in the broadcast
  // cycle T. A request may be changed or dropped before its grant, so the agent checks the
  // broadcast it is granted for and kills it itself at T+3 when it no longer wants it. A miss
  // that evicted a clean line carries that line as its clean-eviction notice (victim_valid and
  // victim_line), which only the memory side reads, at the miss's commit.
  typedef struct packed {
    logic                 valid;
    bus_cmd_e             cmd;
    logic [LineAddrW-1:0] line;
    logic [SrcTagW-1:0]   src_tag;
    logic                 victim_valid;
    logic [LineAddrW-1:0] victim_line;
  } bus_req_t;

  // Address broadcast in cycle T
  typedef struct packed {
    logic                 valid;
    logic [TxnIdW-1:0]    tid;
    logic [AgentW-1:0]    src;
    logic [SrcTagW-1:0]   src_tag;
    bus_cmd_e             cmd;
    logic [LineAddrW-1:0] line;
  } bus_snoop_t;

  // Each agent's answer in cycle T+3, exactly three cycles after the broadcast. Snarf marks an
  // L1 that will take this ReadShared's response as its own fill if it commits.
  typedef struct packed {
    logic              valid;
    logic [TxnIdW-1:0] tid;
    logic              shared;
    logic              owner;
    logic              kill;
    logic              snarf;
  } bus_sresp_t;

  // Commit or kill broadcast in cycle T+4, the ordering point. Shared and owner are the OR of
  // every agent but the requester. Snarf has one bit per L1 that snarfs the response, and the
  // victim fields repeat the request's clean-eviction notice; only the memory side reads them.
  typedef struct packed {
    logic                 valid;
    logic                 killed;
    logic [TxnIdW-1:0]    tid;
    logic [AgentW-1:0]    src;
    logic [SrcTagW-1:0]   src_tag;
    bus_cmd_e             cmd;
    logic [LineAddrW-1:0] line;
    logic                 shared;
    logic                 owner;
    logic [MaxCores-1:0]  snarf;
    logic                 victim_valid;
    logic [LineAddrW-1:0] victim_line;
  } bus_commit_t;

  // Response channel beat, beat 0 holds line bytes 0 to 31. A source holds a beat until its
  // ready, and presents beat 1 in the cycle after beat 0 is taken. Taken beats appear on the
  // broadcast one cycle later, and the last beat frees the transaction ID.
  typedef struct packed {
    logic                 valid;
    logic [TxnIdW-1:0]    tid;
    logic                 beat;
    logic                 err;
    logic [BeatWords-1:0] poison;
    logic [BeatW-1:0]     data;
  } bus_beat_t;

  // Memory-side acknowledgment of written data, one cycle per acknowledgment
  typedef struct packed {
    logic               valid;
    logic [AgentW-1:0]  dst;
    logic [SrcTagW-1:0] src_tag;
    logic               err;
  } bus_cmpl_t;

  // Perform record, observed by the testbench. Events of one cycle are ordered by slot index,
  // after any commit of the same cycle.
  typedef enum logic [2:0] {
    PERF_LOAD  = 3'd0,
    PERF_STORE = 3'd1,
    PERF_AMO   = 3'd2,
    PERF_LR    = 3'd3,
    PERF_SC    = 3'd4,
    PERF_ZERO  = 3'd5
  } perf_kind_e;

  // Where the operation took or put its word
  typedef enum logic [1:0] {
    PERF_SRC_ARRAY   = 2'd0,
    PERF_SRC_LBUF    = 2'd1,
    PERF_SRC_FORWARD = 2'd2
  } perf_src_e;

  typedef struct packed {
    logic                 valid;
    perf_kind_e           kind;
    perf_src_e            src;
    logic [MshrW-1:0]     mshr;
    logic [ThreadW-1:0]   thread;
    logic [ReqTagW-1:0]   tag;
    logic [WordAddrW-1:0] addr;
    logic [ByteEnW-1:0]   be;
    logic [WordW-1:0]     rdata;
    logic [WordW-1:0]     wdata;
  } perf_event_t;

  // Configuration from the register block
  typedef struct packed {
    logic [15:0] lrsc_window;
  } tsd_cfg_t;

  // Error sources: the L1s by core number, the AXI port, then one per L2 bank
  localparam int unsigned ErrL2Banks = 4;
  localparam int unsigned ErrSrcAxi = MemAgent;
  localparam int unsigned ErrSrcL2Base = MemAgent + 1;
  localparam int unsigned ErrSources = ErrSrcL2Base + ErrL2Banks;
  localparam int unsigned SyndromeW = 8;

  // Error kinds, also the low interrupt classes
  typedef enum logic [2:0] {
    ERR_AXI_RD_SLVERR = 3'd0,
    ERR_AXI_RD_DECERR = 3'd1,
    ERR_AXI_WR_SLVERR = 3'd2,
    ERR_AXI_WR_DECERR = 3'd3,
    ERR_ECC_CORR      = 3'd4,
    ERR_ECC_UNCORR    = 3'd5,
    ERR_STORE_DROP    = 3'd6
  } err_kind_e;

  // Path that found an error
  typedef enum logic [1:0] {
    ERR_ORIGIN_PIPE = 2'd0,
    ERR_ORIGIN_COPY = 2'd1,
    ERR_ORIGIN_MEM  = 2'd2
  } err_origin_e;

  // One error event per source and cycle. The syndrome field holds the SECDED syndrome of an
  // ECC error or the AXI response in its low two bits. Lost marks that the source dropped
  // earlier events, which the log shows as an overflow.
  typedef struct packed {
    logic                 valid;
    err_kind_e            kind;
    logic [AgentW-1:0]    src;
    logic [PaddrW-1:0]    addr;
    err_origin_e          origin;
    logic [SyndromeW-1:0] syndrome;
    logic                 lost;
  } err_event_t;

  // Error injection into a data array
  localparam int unsigned InjSetW = 8;
  localparam int unsigned InjWayW = 4;

  // Armed level to one target: flip the bits of the word's codeword in its next write
  typedef struct packed {
    logic                arm;
    logic [WordSelW-1:0] word;
    logic [CodeW-1:0]    flip;
  } inj_ctrl_t;

  // Pulse from the target in the cycle after the flipped write
  typedef struct packed {
    logic               valid;
    logic [InjSetW-1:0] set;
    logic [InjWayW-1:0] way;
  } inj_done_t;

  // Maintenance operations
  typedef enum logic [1:0] {
    MAINT_INVALIDATE = 2'd0,
    MAINT_CLEAN      = 2'd1,
    MAINT_FLUSH      = 2'd2
  } maint_op_e;

  typedef enum logic [1:0] {
    MAINT_SCOPE_L1   = 2'd0,
    MAINT_SCOPE_L2   = 2'd1,
    MAINT_SCOPE_LINE = 2'd2,
    MAINT_SCOPE_ALL  = 2'd3
  } maint_scope_e;

  // Start pulse to one L1 or L2 bank, answered by a done pulse when its share is finished
  typedef struct packed {
    logic                 start;
    maint_op_e            op;
    logic                 one_line;
    logic [LineAddrW-1:0] line;
  } maint_req_t;

  // Address fields
  function automatic logic [LineAddrW-1:0] line_of(input logic [PaddrW-1:0] addr);
    return addr[PaddrW-1:OffsetW];
  endfunction

  function automatic logic [IndexW-1:0] set_of_line(input logic [LineAddrW-1:0] line);
    return line[IndexW-1:0];
  endfunction

  function automatic logic [TagW-1:0] tag_of_line(input logic [LineAddrW-1:0] line);
    return line[LineAddrW-1:IndexW];
  endfunction

  function automatic logic is_writable(input line_state_e state);
    return (state == LS_E) || (state == LS_M);
  endfunction

  function automatic logic is_dirty(input line_state_e state);
    return (state == LS_M) || (state == LS_O) || (state == LS_UPG_O);
  endfunction

  // Data moves whether or not an owner answers
  function automatic logic cmd_always_moves_data(input bus_cmd_e cmd);
    return (cmd == CMD_READ_SHARED) || (cmd == CMD_READ_UNIQUE) || (cmd == CMD_WRITE_BACK);
  endfunction

endpackage
