// Shared L2 definitions

package tsd_l2_pkg;

  import tsd_pkg::*;

  // Geometry
  localparam int unsigned L2Banks = 4;
  localparam int unsigned L2BankW = 2;
  localparam int unsigned L2Sets = 256;
  localparam int unsigned L2SetW = 8;
  localparam int unsigned L2Ways = 16;
  localparam int unsigned L2WayW = 4;
  localparam int unsigned L2TagW = LineAddrW - L2SetW - L2BankW;

  // Give each way a 36-bit slot, so that the 16 ways of a set fill nine 64-bit columns of the
  // register-file macros with no padding
  localparam int unsigned L2TagSlotW = 36;

  // Queues
`ifdef TSD_LAYOUT_L2_MSHRS
  localparam int unsigned L2Mshrs = `TSD_LAYOUT_L2_MSHRS;
  localparam int unsigned L2MshrW = $clog2(L2Mshrs);
`else
  localparam int unsigned L2Mshrs = 8;
  localparam int unsigned L2MshrW = 3;
`endif
  localparam int unsigned L2HitLines = 4;
  localparam int unsigned L2HitW = 2;
  localparam int unsigned L2SweepCycles = L2Sets;
  localparam int unsigned L2Notices = 4;

  // Line data with per-word poison, and its stored codewords
  localparam int unsigned L2LineW = BeatsPerLine * BeatW;
  localparam int unsigned L2LineWords = WordsPerLine;
  localparam int unsigned L2CheckRowW = L2LineWords * CheckW;

  // Tag and state of one way, with one presence bit per L1
  typedef struct packed {
    logic [L2TagW-1:0]   tag;
    logic                valid;
    logic                dirty;
    logic [MaxCores-1:0] presence;
  } l2_tag_t;

  localparam int unsigned L2TagEntryW = $bits(l2_tag_t);

  // One line with poison
  typedef struct packed {
    logic [L2LineWords-1:0] poison;
    logic [L2LineW-1:0]     data;
  } l2_line_t;

  // Read of one line over AXI, held until ready
  typedef struct packed {
    logic                 valid;
    logic [AxiIdW-1:0]    id;
    logic [LineAddrW-1:0] line;
  } l2_rd_req_t;

  // One AXI read beat with RRESP and RUSER
  typedef struct packed {
    logic                 valid;
    logic [AxiIdW-1:0]    id;
    logic                 beat;
    logic [1:0]           resp;
    logic [BeatWords-1:0] poison;
    logic [BeatW-1:0]     data;
  } l2_rd_beat_t;

  // One write beat, held until ready; beat 0 carries the address
  typedef struct packed {
    logic                 valid;
    logic [AxiIdW-1:0]    id;
    logic [LineAddrW-1:0] line;
    logic                 beat;
    logic [BeatWords-1:0] poison;
    logic [BeatW-1:0]     data;
  } l2_wr_beat_t;

  // One write response with BRESP
  typedef struct packed {
    logic              valid;
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
  } l2_wr_rsp_t;

  // Write of one way's tag and state
  typedef struct packed {
    logic              valid;
    logic [L2SetW-1:0] set;
    logic [L2WayW-1:0] way;
    l2_tag_t           entry;
  } l2_tag_wr_t;

  // MSHR jobs
  typedef enum logic [2:0] {
    L2_MSHR_MISS  = 3'd0,
    L2_MSHR_WB    = 3'd1,
    L2_MSHR_CBO   = 3'd2,
    L2_MSHR_CLEAN = 3'd3,
    L2_MSHR_EVICT = 3'd4
  } l2_mshr_kind_e;

  // MSHR allocation at the commit
  typedef struct packed {
    logic                 valid;
    l2_mshr_kind_e        kind;
    logic [LineAddrW-1:0] line;
    logic [L2WayW-1:0]    way;
    logic [TxnIdW-1:0]    tid;
    logic [AgentW-1:0]    src;
    logic [SrcTagW-1:0]   src_tag;
    logic                 zero;
    logic                 walk;
    logic                 drop;
    logic                 refresh;
    logic [MaxCores-1:0]  presence;
    l2_tag_t              entry;
  } l2_alloc_t;

  // What an MSHR holds, for the lookup's kill and victim checks. Presence is what the entry
  // will write for its line, and open stays set until that tag write is issued.
  typedef struct packed {
    logic                 valid;
    logic [LineAddrW-1:0] line;
    logic                 victim_valid;
    logic [LineAddrW-1:0] victim_line;
    logic [L2SetW-1:0]    set;
    logic [L2WayW-1:0]    way;
    logic                 walk;
    logic                 open;
    logic [MaxCores-1:0]  presence;
  } l2_hold_t;

  // L1s that take a line at a commit, which cancel their queued notices of it
  typedef struct packed {
    logic                 valid;
    logic [LineAddrW-1:0] line;
    logic [MaxCores-1:0]  cores;
  } l2_taken_t;

  // Clean-eviction notice: clear one L1's presence bit of one line
  typedef struct packed {
    logic                 valid;
    logic [LineAddrW-1:0] line;
    logic [MaxCores-1:0]  clear;
  } l2_notice_t;

  // Maintenance walk position
  localparam int unsigned L2WalkPosW = L2SetW + L2WayW;

  typedef struct packed {
    logic              valid;
    logic [L2SetW-1:0] set;
    logic [L2WayW-1:0] way;
  } l2_walk_pass_t;

  // Array read request and the destination of its data
  typedef struct packed {
    logic                 valid;
    logic                 hit;
    logic [L2MshrW-1:0]   mshr;
    logic [L2SetW-1:0]    set;
    logic [L2WayW-1:0]    way;
    logic [LineAddrW-1:0] line;
  } l2_data_rd_t;

  // Hit-queue resolution at the commit
  typedef struct packed {
    logic              valid;
    logic              send;
    logic [TxnIdW-1:0] tid;
  } l2_hit_resolve_t;

  // Tag row of one set
  typedef l2_tag_t [L2Ways-1:0] l2_row_t;

  // Lookup transaction, and its state from T+2 to the commit
  typedef struct packed {
    logic                 valid;
    logic                 own;
    logic [TxnIdW-1:0]    tid;
    logic [AgentW-1:0]    src;
    logic [SrcTagW-1:0]   src_tag;
    bus_cmd_e             cmd;
    logic [LineAddrW-1:0] line;
    logic [L2SetW-1:0]    set;
  } l2_look_info_t;

  typedef struct packed {
    l2_look_info_t       info;
    l2_row_t             row;
    logic                hit;
    logic [L2WayW-1:0]   way;
    logic                kill;
    logic                mshr_res;
    logic                hitq_res;
    logic                clean;
    logic                victim_sel;
    logic [L2Ways-1:0]   victim_class;
    logic [L2Ways-1:0]   victim_any;
    logic [L2WayW-1:0]   victim_way;
    logic                walk;
    logic                walk_take;
    logic                notice;
    logic [MaxCores-1:0] notice_clear;
  } l2_look_late_t;

  // One-hot presence bit of an L1 agent
  function automatic logic [MaxCores-1:0] l2_core_bit(input logic [AgentW-1:0] agent);
    return MaxCores'(1) << agent[$clog2(MaxCores)-1:0];
  endfunction

  // Apply a tag write to the row of its set
  function automatic l2_row_t l2_forward(input l2_row_t row, input logic [L2SetW-1:0] set,
                                         input l2_tag_wr_t wr);
    l2_row_t result;
    result = row;
    if (wr.valid && (wr.set == set)) begin
      result[wr.way] = wr.entry;
    end
    return result;
  endfunction

  // Address fields. The bank and set are the low line-address bits XOR-folded with the tag, so
  // that buffers aligned on large powers of two spread over the banks and sets. Only tag bits
  // take part, so a tag, set and bank still name exactly one line.
  function automatic logic [L2TagW-1:0] l2_tag_of(input logic [LineAddrW-1:0] line);
    return line[LineAddrW-1-:L2TagW];
  endfunction

  function automatic logic [L2BankW-1:0] l2_bank_fold(input logic [L2TagW-1:0] tag);
    logic [L2BankW-1:0] fold;
    fold = '0;
    for (int unsigned i = 0; i < L2TagW / L2BankW; i++) begin
      fold ^= tag[i*L2BankW+:L2BankW];
    end
    return fold;
  endfunction

  function automatic logic [L2SetW-1:0] l2_set_fold(input logic [L2TagW-1:0] tag);
    logic [L2SetW-1:0] fold;
    fold = '0;
    for (int unsigned i = 0; i < L2TagW / L2SetW; i++) begin
      fold ^= tag[i*L2SetW+:L2SetW];
    end
    return fold;
  endfunction

  function automatic logic [L2BankW-1:0] l2_bank_of(input logic [LineAddrW-1:0] line);
    return line[L2BankW-1:0] ^ l2_bank_fold(l2_tag_of(line));
  endfunction

  function automatic logic [L2SetW-1:0] l2_set_of(input logic [LineAddrW-1:0] line);
    return line[L2BankW+:L2SetW] ^ l2_set_fold(l2_tag_of(line));
  endfunction

  function automatic logic [LineAddrW-1:0] l2_line_of(
      input logic [L2TagW-1:0] tag, input logic [L2SetW-1:0] set, input logic [L2BankW-1:0] bank);
    return {tag, set ^ l2_set_fold(tag), bank ^ l2_bank_fold(tag)};
  endfunction

endpackage
