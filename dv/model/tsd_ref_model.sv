// Memory reference model and witness-order checker

module tsd_ref_model
  import tsd_pkg::*;
  import tsd_dv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  typedef struct {
    longint          seq;
    longint unsigned word;
    logic [7:0]      be;
    logic [63:0]     data;
    bit              will_drop;
    bit              is_release;
    bit              maybe_performed;
  } store_t;

  typedef struct {
    bit              valid;
    bit              optional;
    longint unsigned line;
    bus_cmd_e        cmd;
    int unsigned     src;
    logic [63:0]     words[WordsPerLine];
    logic [7:0]      unknown[WordsPerLine];
  } snapshot_t;

  // Requests waiting for their response, in acceptance order
  dv_req_t outstanding[MaxThreads][$];

  // Stores accepted and not yet performed
  store_t pending_stores[MaxThreads][$];

  // Memory in witness order, and bytes whose value a failed write lost
  logic [63:0] shadow[longint unsigned];
  logic [7:0] unknown[longint unsigned];

  // Unique holder of each line by the commit stream
  int unsigned writer[longint unsigned];

  snapshot_t snapshot[TxnIds];

  // Line whose events are printed (+trace_line=HEX, the line address)
  longint unsigned trace_line;
  bit tracing;

  bit sticky_error[MaxThreads];
  bit in_reset;
  longint last_progress;
  int unsigned stat_loads;
  int unsigned stat_stores;
  int unsigned stat_commits;
  int unsigned stat_kills;
  int unsigned stat_beats;
  int unsigned stat_responses;
  int unsigned stat_forwarded;
  int unsigned stat_open_runs;
  int unsigned stat_skipped_stores;
  longint stat_max_latency;

  function automatic void trace(longint unsigned line, string text);
    if (tracing && (line == trace_line)) $display("[%0d] trace 0x%0x: %s", cycle, line, text);
  endfunction

  function automatic logic [63:0] shadow_word(longint unsigned word);
    if (shadow.exists(word)) return shadow[word];
    return initial_word(word);
  endfunction

  function automatic logic [7:0] unknown_bytes(longint unsigned word);
    if (unknown.exists(word)) return unknown[word];
    return '0;
  endfunction

  function automatic longint unsigned line_of_word(longint unsigned word);
    return word >> (OffsetW - 3);
  endfunction

  function automatic longint unsigned line_of_req(core_req_t req);
    return longint'(req.addr) >> OffsetW;
  endfunction

  function automatic string who(int unsigned gid);
    return $sformatf("core %0d thread %0d", gid / ThreadsPerCore, gid % ThreadsPerCore);
  endfunction

  function automatic bit is_memory_op(core_op_e op);
    return op != OP_FENCE;
  endfunction

  function automatic bit is_atomic_op(core_op_e op);
    return (op == OP_LR) || (op == OP_SC) || (op == OP_AMO) || (op == OP_CBO_CLEAN) ||
        (op == OP_CBO_FLUSH) || (op == OP_CBO_INVAL) || (op == OP_CBO_ZERO);
  endfunction

  // Byte enables out of shape, or an operation or AMO function that does not exist
  function automatic bit is_malformed(core_req_t req);
    if (req.op > OP_FENCE) return 1'b1;
    if ((req.op == OP_AMO) && (req.amo_fn > AMO_MAXU)) return 1'b1;
    if ((req.op == OP_FENCE) || ((req.op >= OP_CBO_CLEAN) && (req.op <= OP_CBO_ZERO))) return 1'b0;
    if ((req.op == OP_AMO) || (req.op == OP_LR) || (req.op == OP_SC)) begin
      return (req.be != 8'hff) && (req.be != 8'h0f) && (req.be != 8'hf0);
    end
    return !be_legal(req.be);
  endfunction

  // Synchronise with memory after a reset, which drops every cached copy
  function automatic void restart();
    for (int core = 0; core < MaxCores; core++) begin
      stream_outstanding[core] = 0;
      misses_in_flight[core]   = 0;
    end
    for (int gid = 0; gid < MaxThreads; gid++) begin
      outstanding[gid].delete();
      pending_stores[gid].delete();
      sticky_error[gid] = 1'b0;
    end
    shadow.delete();
    foreach (axi_mem[word]) shadow[word] = axi_mem[word];
    shadow_poison.delete();
    foreach (axi_poison[word]) shadow_poison[word] = axi_poison[word];
    unknown.delete();
    writer.delete();
    for (int tid = 0; tid < TxnIds; tid++) snapshot[tid].valid = 1'b0;
    atomics_restart();
    accept_queue.delete();
    perf_queue.delete();
    commit_queue.delete();
    beat_queue.delete();
    rsp_queue.delete();
    lost_line_queue.delete();
    last_progress = cycle;
  endfunction

  // Accepted request
  function automatic void accept(dv_req_t item);
    int unsigned gid;
    gid = item.core * ThreadsPerCore + item.thread;
    for (int index = 0; index < outstanding[gid].size(); index++) begin
      if (outstanding[gid][index].req.tag == item.req.tag) begin
        fail($sformatf("%s reuses tag %0d while it is outstanding", who(gid), item.req.tag));
      end
    end
    item.performed = 1'b0;
    item.late = 1'b0;
    item.expect_status = RSP_OKAY;
    if (is_malformed(item.req) || (is_atomic_op(item.req.op) && !atomics_built)) begin
      item.expect_status = RSP_ERROR;
    end else if ((item.req.op == OP_LOAD) || (item.req.op == OP_LR) ||
                 (item.req.op == OP_AMO)) begin
      if (read_resp_of(item.req.addr) != AxiOkay) item.expect_status = RSP_ERROR;
      else if (word_poisoned(longint'(item.req.addr) >> 3)) item.expect_status = RSP_POISON;
    end
    if ((item.req.op == OP_STORE) && (item.expect_status == RSP_OKAY)) begin
      store_t store;
      store.seq = item.seq;
      store.word = longint'(item.req.addr) >> 3;
      store.be = item.req.be;
      store.data = item.req.data;
      store.will_drop = read_resp_of(item.req.addr) != AxiOkay;
      store.is_release = item.req.rl;
      store.maybe_performed = 1'b0;
      pending_stores[gid].push_back(store);
    end
    outstanding[gid].push_back(item);
    trace(line_of_req(item.req), $sformatf("accept %s tag %0d %s addr 0x%0x be %02x data 0x%0x",
                                           who(gid), item.req.tag, item.req.op.name(),
                                           item.req.addr, item.req.be, item.req.data));
    atomics_accept(gid, item);
    if (in_region(item.req.addr, StreamBase)) stream_outstanding[item.core]++;
    log_event(LogAccept, gid, item.req.tag, item.req.op, line_of_req(item.req), '0, '0, 1'b0,
              item.req.data, RSP_OKAY);
  endfunction

  // Commit stream: ownership and snapshots of data-moving transactions
  function automatic void commit(bus_commit_t commit_event);
    longint unsigned line;
    bit              is_cbo;
    bit              moves_data;
    line = commit_event.line;
    trace(line, $sformatf("%s %s tid %0d src %0d tag %0d shared %0d owner %0d",
                          commit_event.killed ? "kill" : "commit", commit_event.cmd.name(),
                          commit_event.tid, commit_event.src, commit_event.src_tag,
                          commit_event.shared, commit_event.owner));
    log_event(LogCommit, 0, '0, OP_LOAD, line, commit_event, commit_event.tid, 1'b0, '0, RSP_OKAY);
    atomics_commit(commit_event);
    if (commit_event.killed) begin
      stat_kills++;
      return;
    end
    stat_commits++;
    if (commits_of_cmd.exists(commit_event.cmd)) commits_of_cmd[commit_event.cmd]++;
    else commits_of_cmd[commit_event.cmd] = 1;
    case (commit_event.cmd)
      CMD_READ_SHARED: begin
        if (commit_event.shared) writer.delete(line);
        else writer[line] = commit_event.src;
      end
      CMD_READ_UNIQUE, CMD_UPGRADE, CMD_MAKE_UNIQUE: writer[line] = commit_event.src;
      CMD_WRITE_BACK: begin
        if (writer.exists(line) && (writer[line] == commit_event.src)) writer.delete(line);
      end
      CMD_CLEAN_SHARED: begin
        // Another M holder goes to O. The requester's own copy ends E when no other cache
        // answered shared, else S. An E holder elsewhere answers shared without owner and
        // stays E, so it keeps the line writable.
        if (!commit_event.shared) writer[line] = commit_event.src;
        else if (commit_event.owner) writer.delete(line);
      end
      default: begin
        writer.delete(line);
        if (commit_event.cmd == CMD_MAKE_INVALID) adopt_memory(line);
      end
    endcase

    // The requester's own dirty line is not in the owner bit, so a CBO may move data without it
    is_cbo = (commit_event.cmd == CMD_CLEAN_SHARED) || (commit_event.cmd == CMD_CLEAN_INVALID) ||
        (commit_event.cmd == CMD_BACK_INVALIDATE);
    moves_data = cmd_always_moves_data(commit_event.cmd) || is_cbo;
    if (moves_data) begin
      snapshot_t taken;
      if (snapshot[commit_event.tid].valid && !snapshot[commit_event.tid].optional) begin
        fail($sformatf("transaction %0d commits while its previous data is unsent", commit_event.tid
             ));
      end
      taken.valid    = 1'b1;
      taken.optional = is_cbo && !commit_event.owner;
      taken.line     = line;
      taken.cmd      = commit_event.cmd;
      taken.src      = commit_event.src;
      for (int word = 0; word < WordsPerLine; word++) begin
        longint unsigned index;
        index = line * WordsPerLine + word;
        taken.words[word] = shadow_word(index);
        taken.unknown[word] = unknown_bytes(index);
      end
      snapshot[commit_event.tid] = taken;
    end
  endfunction

  // Response channel beats carry the line as it stood at commit
  function automatic void beat(bus_beat_t beat_event);
    snapshot_t taken;
    stat_beats++;
    taken = snapshot[beat_event.tid];
    log_event(LogBeat, 0, '0, OP_LOAD, taken.line, '0, beat_event.tid, beat_event.beat,
              beat_event.data[63:0], RSP_OKAY);
    if (!taken.valid) begin
      fail($sformatf(
           "beat %0d of transaction %0d has no committed transaction",
           beat_event.beat,
           beat_event.tid
           ));
      return;
    end
    if (!beat_event.err) begin
      for (int word = 0; word < BeatWords; word++) begin
        int unsigned index;
        logic [63:0] mask;
        index = beat_event.beat * BeatWords + word;
        for (int byte_index = 0; byte_index < 8; byte_index++) begin
          mask[byte_index*8+:8] = taken.unknown[index][byte_index] ? 8'h00 : 8'hff;
        end
        if (!beat_event.poison[word] &&
            (((beat_event.data[word*64+:64] ^ taken.words[index]) & mask) != 0)) begin
          fail($sformatf(
               {
                 "data of %s line 0x%0x word %0d on the bus is 0x%016x, the line ",
                 "held 0x%016x at commit"
               },
               taken.cmd.name(),
               taken.line,
               index,
               beat_event.data[word*64+:64],
               taken.words[index]
               ));
        end
      end
    end
    if (beat_event.beat) snapshot[beat_event.tid].valid = 1'b0;
  endfunction

  function automatic int find_tag(int unsigned gid, logic [ReqTagW-1:0] tag);
    for (int index = 0; index < outstanding[gid].size(); index++) begin
      if (outstanding[gid][index].req.tag == tag) return index;
    end
    return -1;
  endfunction

  // Value a load must see, byte by byte, in witness order
  function automatic void expected_load(int unsigned gid, longint seq, longint unsigned word,
                                        output logic [63:0] value, output logic [7:0] skip,
                                        output bit forwarded);
    value = shadow_word(word);
    skip = unknown_bytes(word);
    forwarded = 1'b0;
    for (int index = 0; index < pending_stores[gid].size(); index++) begin
      store_t store;
      store = pending_stores[gid][index];
      if ((store.seq < seq) && (store.word == word)) begin
        for (int byte_index = 0; byte_index < 8; byte_index++) begin
          if (store.be[byte_index] && store.maybe_performed) begin
            if (value[byte_index*8+:8] != store.data[byte_index*8+:8]) skip[byte_index] = 1'b1;
          end else if (store.be[byte_index]) begin
            value[byte_index*8+:8] = store.data[byte_index*8+:8];
            skip[byte_index] = 1'b0;
            forwarded = 1'b1;
          end
        end
      end
    end
  endfunction

  function automatic bit bytes_differ(logic [63:0] seen, logic [63:0] expected, logic [7:0] be);
    for (int byte_index = 0; byte_index < 8; byte_index++) begin
      if (be[byte_index] && (seen[byte_index*8+:8] != expected[byte_index*8+:8])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [63:0] merge_bytes(logic [63:0] base, logic [63:0] data, logic [7:0] be);
    for (int byte_index = 0; byte_index < 8; byte_index++) begin
      if (be[byte_index]) base[byte_index*8+:8] = data[byte_index*8+:8];
    end
    return base;
  endfunction

  function automatic void write_shadow(longint unsigned word, logic [63:0] data, logic [7:0] be);
    shadow[word] = merge_bytes(shadow_word(word), data, be);
    if (be == 8'hff) shadow_poison[word] = 1'b0;
    if (unknown.exists(word)) unknown[word] &= ~be;
  endfunction

  // No store performs outside the line's unique holder
  function automatic void check_writer(perf_rec_t record, longint unsigned word);
    longint unsigned line;
    line = line_of_word(word);
    if (!writer.exists(line) || (writer[line] != record.core)) begin
      fail($sformatf(
           "%s performs in core %0d on line 0x%0x, whose unique holder is %s",
           record.perf.kind.name(),
           record.core,
           line,
           writer.exists(
               line
           ) ? $sformatf(
               "core %0d", writer[line]
           ) : "none"
           ));
    end
  endfunction

  // AMO result on the accessed bytes
  function automatic logic [63:0] amo_result(amo_fn_e fn, logic [63:0] old, logic [63:0] operand,
                                             logic [7:0] be);
    int unsigned shift;
    bit wide;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] r;
    wide = be == 8'hff;
    shift = (be == 8'hf0) ? 32 : 0;
    a = old >> shift;
    b = operand >> shift;
    if (!wide) begin
      a = {{32{a[31]}}, a[31:0]};
      b = {{32{b[31]}}, b[31:0]};
    end
    case (fn)
      AMO_SWAP: r = b;
      AMO_ADD:  r = a + b;
      AMO_XOR:  r = a ^ b;
      AMO_AND:  r = a & b;
      AMO_OR:   r = a | b;
      AMO_MIN:  r = ($signed(a) < $signed(b)) ? a : b;
      AMO_MAX:  r = ($signed(a) > $signed(b)) ? a : b;
      AMO_MINU: r = (wide ? (a < b) : (a[31:0] < b[31:0])) ? a : b;
      default:  r = (wide ? (a > b) : (a[31:0] > b[31:0])) ? a : b;
    endcase
    return merge_bytes(old, r << shift, be);
  endfunction

  // Reads of one thread to one line perform in request order
  function automatic void check_perform_order(int unsigned gid, int index);
    dv_req_t item;
    item = outstanding[gid][index];
    for (int older = 0; older < index; older++) begin
      dv_req_t prior;
      prior = outstanding[gid][older];
      if (((prior.req.op == OP_LOAD) || (prior.req.op == OP_LR) || (prior.req.op == OP_AMO)) &&
          !prior.performed && (prior.expect_status != RSP_ERROR) &&
          (line_of_req(
              prior.req
          ) == line_of_req(
              item.req
          ))) begin
        fail($sformatf(
             "%s %s tag %0d performs before older %s tag %0d on its line",
             who(
                 gid
             ),
             item.req.op.name(),
             item.req.tag,
             prior.req.op.name(),
             prior.req.tag
             ));
      end
    end
  endfunction

  // An aq or rl operation performs after every older aq or rl operation of its thread
  function automatic void check_rcsc_order(int unsigned gid, dv_req_t item);
    if (!item.req.aq && !item.req.rl) return;
    for (int index = 0; index < pending_stores[gid].size(); index++) begin
      if ((pending_stores[gid][index].seq < item.seq) &&
          pending_stores[gid][index].is_release &&
          !pending_stores[gid][index].maybe_performed) begin
        fail($sformatf(
             "%s %s tag %0d performs before its older release store to word 0x%0x",
             who(
                 gid
             ),
             item.req.op.name(),
             item.req.tag,
             pending_stores[gid][index].word
             ));
      end
    end
  endfunction

  // Atomics wait for the thread's older buffered stores to their line
  function automatic void check_atomic_order(int unsigned gid, dv_req_t item);
    for (int index = 0; index < pending_stores[gid].size(); index++) begin
      if ((pending_stores[gid][index].seq < item.seq) && (line_of_word(
              pending_stores[gid][index].word
          ) == line_of_req(
              item.req
          )) && !pending_stores[gid][index].maybe_performed) begin
        fail($sformatf(
             "%s %s tag %0d performs before its older store to word 0x%0x",
             who(
                 gid
             ),
             item.req.op.name(),
             item.req.tag,
             pending_stores[gid][index].word
             ));
      end
    end
  endfunction

  `include "tsd_ref_atomics.svh"

  // Perform record of one L1
  function automatic void perform(perf_rec_t record);
    int unsigned gid;
    int index;
    longint unsigned word;
    perf_event_t perf;
    perf = record.perf;
    gid  = record.core * ThreadsPerCore + perf.thread;
    word = perf.addr;
    trace(line_of_word(word), $sformatf(
          "perform %s %s tag %0d from %s mshr %0d word 0x%0x be %02x rdata 0x%0x wdata 0x%0x",
          perf.kind.name(), who(gid), perf.tag, perf.src.name(), perf.mshr, word, perf.be,
          perf.rdata, perf.wdata));
    case (perf.kind)
      PERF_LOAD, PERF_LR, PERF_AMO: begin
        logic [63:0] expected;
        logic [7:0] skip;
        bit forwarded;
        index = find_tag(gid, perf.tag);
        if ((index < 0) || outstanding[gid][index].performed ||
            (outstanding[gid][index].req.op != ((perf.kind == PERF_LOAD) ? OP_LOAD :
                                                 (perf.kind == PERF_LR) ? OP_LR : OP_AMO))) begin
          fail($sformatf(
               "%s perform event for %s tag %0d matches no outstanding request",
               perf.kind.name(),
               who(
                   gid
               ),
               perf.tag
               ));
          return;
        end
        if ((word != (longint'(outstanding[gid][index].req.addr) >> 3)) ||
            (perf.be != outstanding[gid][index].req.be)) begin
          fail($sformatf(
               "%s perform event for %s tag %0d names word 0x%0x be %02x, not its request",
               perf.kind.name(),
               who(
                   gid
               ),
               perf.tag,
               word,
               perf.be
               ));
        end
        if (outstanding[gid][index].expect_status == RSP_ERROR) begin
          fail($sformatf(
               "%s perform event for %s tag %0d, which must answer RSP_ERROR",
               perf.kind.name(),
               who(
                   gid
               ),
               perf.tag
               ));
        end
        check_perform_order(gid, index);
        check_rcsc_order(gid, outstanding[gid][index]);
        check_rcsc_performed(gid, outstanding[gid][index]);
        outstanding[gid][index].performed  = 1'b1;
        outstanding[gid][index].perf_rdata = perf.rdata;
        if (perf.kind == PERF_LR) lr_performed(gid, outstanding[gid][index]);
        if (perf.kind != PERF_LOAD) check_atomic_order(gid, outstanding[gid][index]);
        if (outstanding[gid][index].expect_status != RSP_OKAY) return;
        expected_load(gid, outstanding[gid][index].seq, word, expected, skip, forwarded);
        if (perf.kind == PERF_AMO) forwarded = 1'b0;
        stat_loads++;
        if (forwarded) stat_forwarded++;
        checks++;
        if (bytes_differ(perf.rdata, expected, perf.be & ~skip)) begin
          fail($sformatf(
               {
                 "%s by %s tag %0d at word 0x%0x be %02x read 0x%016x, ",
                 "the latest store in witness order%s gives 0x%016x"
               },
               perf.kind.name(),
               who(
                   gid
               ),
               perf.tag,
               word,
               perf.be,
               perf.rdata,
               forwarded ? " or own buffer" : "",
               expected
               ));
        end
        if (perf.kind == PERF_AMO) begin
          check_writer(record, word);
          if (bytes_differ(
                  perf.wdata,
                  amo_result(
                      outstanding[gid][index].req.amo_fn,
                      expected,
                      outstanding[gid][index].req.data,
                      perf.be
                  ),
                  perf.be
              )) begin
            fail($sformatf("AMO by %s tag %0d wrote 0x%016x", who(gid), perf.tag, perf.wdata));
          end
          write_shadow(word, perf.wdata, perf.be);
          break_reservations_by_write(gid, line_of_word(word), "AMO");
        end
      end
      PERF_STORE: begin
        logic [63:0] merged;
        logic [7:0] merged_be;
        int leading;
        int skipped;
        int shortest;
        int longest;
        int count;
        check_writer(record, word);
        if (read_resp_of(word << 3) != AxiOkay) begin
          fail($sformatf("store performs on word 0x%0x, whose fill cannot succeed", word));
        end

        // Count the word's oldest stores that an earlier perform may already have taken
        leading = 0;
        for (int position = 0; position < pending_stores[gid].size(); position++) begin
          if (pending_stores[gid][position].word != word) continue;
          if (!pending_stores[gid][position].maybe_performed) break;
          leading++;
        end

        // Find the runs of this thread's oldest stores to the word that give the entry, first
        // with those stores in the run and then without them. A younger store that rewrites
        // bytes with the values they already hold can make several runs match.
        shortest = 0;
        longest  = 0;
        skipped  = 0;
        for (int skip = 0; (skip <= leading) && (shortest == 0); skip++) begin
          merged = shadow_word(word);
          merged_be = '0;
          count = 0;
          skipped = skip;
          for (int position = 0; position < pending_stores[gid].size(); position++) begin
            if (pending_stores[gid][position].word != word) continue;
            count++;
            if (count <= skip) continue;
            merged = merge_bytes(merged, pending_stores[gid][position].data,
                                 pending_stores[gid][position].be);
            merged_be |= pending_stores[gid][position].be;
            if ((merged_be == perf.be) && !bytes_differ(merged, perf.wdata, perf.be)) begin
              if (shortest == 0) shortest = count - skip;
              longest = count - skip;
            end
          end
        end
        if (shortest == 0) begin
          fail($sformatf(
               {
                 "store performed by %s at word 0x%0x be %02x data 0x%016x ",
                 "matches no run of its buffered stores"
               },
               who(
                   gid
               ),
               word,
               perf.be,
               perf.wdata
               ));
        end
        if (longest > shortest) stat_open_runs++;
        if ((shortest > 0) && (skipped > 0)) stat_skipped_stores += skipped;

        // Retire the shortest run and the stores skipped ahead of it. The stores that only a
        // longer run takes stay pending, marked as possibly performed.
        count = 0;
        for (int position = 0; (position < pending_stores[gid].size()) && (shortest > 0);) begin
          if (pending_stores[gid][position].word != word) begin
            position++;
            continue;
          end
          count++;
          if (count <= skipped + shortest) begin
            pending_stores[gid].delete(position);
            continue;
          end
          if (count <= skipped + longest) pending_stores[gid][position].maybe_performed = 1'b1;
          position++;
        end
        write_shadow(word, perf.wdata, perf.be);
        break_reservations_by_write(gid, line_of_word(word), "store");
        stat_stores++;
        checks++;
      end
      PERF_SC: begin
        index = find_tag(gid, perf.tag);
        if ((index < 0) || (outstanding[gid][index].req.op != OP_SC)) begin
          fail($sformatf(
               "SC perform event for %s tag %0d matches no outstanding SC", who(gid), perf.tag));
          return;
        end
        if ((word != (longint'(outstanding[gid][index].req.addr) >> 3)) ||
            (perf.be != outstanding[gid][index].req.be) ||
            bytes_differ(
                perf.wdata, outstanding[gid][index].req.data, perf.be
            )) begin
          fail($sformatf(
               "SC perform event for %s tag %0d names word 0x%0x be %02x data 0x%016x",
               who(
                   gid
               ),
               perf.tag,
               word,
               perf.be,
               perf.wdata
               ));
        end
        check_rcsc_order(gid, outstanding[gid][index]);
        check_rcsc_performed(gid, outstanding[gid][index]);
        outstanding[gid][index].performed = 1'b1;
        check_atomic_order(gid, outstanding[gid][index]);
        check_writer(record, word);
        sc_performed(gid, outstanding[gid][index]);
        write_shadow(word, perf.wdata, perf.be);
        break_reservations_by_write(gid, line_of_word(word), "SC");
      end
      default: begin
        index = find_tag(gid, perf.tag);
        if ((index < 0) || (outstanding[gid][index].req.op != OP_CBO_ZERO)) begin
          fail($sformatf(
               "zero perform event for %s tag %0d matches no outstanding cbo.zero",
               who(
                   gid
               ),
               perf.tag
               ));
        end else begin
          check_atomic_order(gid, outstanding[gid][index]);
          outstanding[gid][index].performed = 1'b1;
        end
        check_writer(record, word);
        for (int position = 0; position < WordsPerLine; position++) begin
          write_shadow((line_of_word(word) << (OffsetW - 3)) + position, '0, 8'hff);
        end
        break_reservations_by_write(gid, line_of_word(word), "cbo.zero");
      end
    endcase
  endfunction

  // Response order, status and value
  function automatic void respond(rsp_rec_t record);
    int unsigned gid;
    int index;
    dv_req_t item;
    rsp_status_e expected_status;
    gid = record.core * ThreadsPerCore + record.rsp.thread;
    stat_responses++;
    last_progress = cycle;
    last_activity = cycle;
    index = find_tag(gid, record.rsp.tag);
    if (index < 0) begin
      fail($sformatf("response to %s tag %0d has no outstanding request", who(gid), record.rsp.tag
           ));
      return;
    end
    item = outstanding[gid][index];
    trace(line_of_req(item.req), $sformatf("response %s tag %0d %s %s data 0x%0x", who(gid),
                                           item.req.tag, item.req.op.name(),
                                           record.rsp.status.name(), record.rsp.data));
    checks++;
    check_held_behind(gid, index);
    log_event(LogResponse, gid, item.req.tag, item.req.op, line_of_req(item.req), '0, '0, 1'b0,
              record.rsp.data, record.rsp.status);

    // Requests to one line respond in order, and nothing passes a fence or an acquire
    if (!is_malformed(item.req)) begin
      for (int older = 0; older < index; older++) begin
        dv_req_t prior;
        prior = outstanding[gid][older];
        if (is_malformed(prior.req)) continue;
        if ((prior.req.op == OP_FENCE) || prior.req.aq) begin
          fail($sformatf(
               "%s tag %0d responds ahead of older %s tag %0d",
               who(
                   gid
               ),
               item.req.tag,
               prior.req.op.name(),
               prior.req.tag
               ));
        end else if ((item.req.op == OP_FENCE) || item.req.rl) begin
          fail($sformatf(
               "%s %s tag %0d responds before older %s tag %0d",
               who(
                   gid
               ),
               item.req.op.name(),
               item.req.tag,
               prior.req.op.name(),
               prior.req.tag
               ));
        end else if (line_of_req(prior.req) == line_of_req(item.req)) begin
          fail($sformatf(
               {
                 "%s %s tag %0d at 0x%0x responds before older %s tag %0d at 0x%0x ",
                 "(accepted cycles %0d and %0d)"
               },
               who(
                   gid
               ),
               item.req.op.name(),
               item.req.tag,
               item.req.addr,
               prior.req.op.name(),
               prior.req.tag,
               prior.req.addr,
               item.accept_cycle,
               prior.accept_cycle
               ));
        end
      end
    end

    // Fences and releases wait for older stores, and report a dropped one
    expected_status = item.expect_status;
    if (((item.req.op == OP_FENCE) || item.req.rl) && (expected_status == RSP_OKAY)) begin
      for (int position = 0; position < pending_stores[gid].size();) begin
        if (pending_stores[gid][position].seq < item.seq) begin
          if (pending_stores[gid][position].will_drop) begin
            sticky_error[gid] = 1'b1;
          end else if (!pending_stores[gid][position].maybe_performed) begin
            fail($sformatf(
                 "%s %s tag %0d responds before older store to word 0x%0x performed",
                 who(
                     gid
                 ),
                 item.req.op.name(),
                 item.req.tag,
                 pending_stores[gid][position].word
                 ));
          end
          pending_stores[gid].delete(position);
        end else begin
          position++;
        end
      end
      if (sticky_error[gid]) expected_status = RSP_ERROR;
      sticky_error[gid] = 1'b0;
    end
    if (record.rsp.status != expected_status) begin
      fail($sformatf(
           "%s %s tag %0d at 0x%0x responds %s, expected %s",
           who(
               gid
           ),
           item.req.op.name(),
           item.req.tag,
           item.req.addr,
           record.rsp.status.name(),
           expected_status.name()
           ));
    end

    // Load data is the value bound at its perform event
    if ((expected_status == RSP_OKAY) && (record.rsp.status == RSP_OKAY) &&
        ((item.req.op == OP_LOAD) || (item.req.op == OP_LR) || (item.req.op == OP_AMO))) begin
      if (!item.performed) begin
        fail($sformatf(
             "%s load tag %0d at 0x%0x responds with no perform event",
             who(
                 gid
             ),
             item.req.tag,
             item.req.addr
             ));
      end else if (bytes_differ(record.rsp.data, item.perf_rdata, item.req.be)) begin
        fail($sformatf(
             "%s load tag %0d at 0x%0x returns 0x%016x but bound 0x%016x",
             who(
                 gid
             ),
             item.req.tag,
             item.req.addr,
             record.rsp.data,
             item.perf_rdata
             ));
      end
    end

    // The whole word goes back for reads, zero for stores, CBOs and fences
    if ((record.rsp.status == RSP_OKAY) && item.performed &&
        ((item.req.op == OP_LOAD) || (item.req.op == OP_LR) || (item.req.op == OP_AMO)) &&
        (record.rsp.data != item.perf_rdata)) begin
      fail($sformatf(
           "%s tag %0d returns word 0x%016x, its perform record holds 0x%016x",
           who(
               gid
           ),
           item.req.tag,
           record.rsp.data,
           item.perf_rdata
           ));
    end
    if ((record.rsp.status == RSP_OKAY) && (record.rsp.data != '0) &&
        ((item.req.op == OP_STORE) || (item.req.op == OP_FENCE) ||
         ((item.req.op >= OP_CBO_CLEAN) && (item.req.op <= OP_CBO_ZERO)))) begin
      fail($sformatf(
           "%s %s tag %0d returns data 0x%016x, not zero",
           who(
               gid
           ),
           item.req.op.name(),
           item.req.tag,
           record.rsp.data
           ));
    end

    // Reservations, SC verdicts and the memory image behind a clean or flush
    if (item.req.op == OP_LR) lr_responded(gid, item, record.rsp.status);
    if ((item.req.op == OP_SC) && (record.rsp.status == RSP_OKAY)) begin
      sc_responded(gid, item, record.rsp.data);
    end
    if ((item.req.op >= OP_CBO_CLEAN) && (item.req.op <= OP_CBO_ZERO) &&
        (record.rsp.status == RSP_OKAY)) begin
      check_atomic_order(gid, item);
      if (item.req.op <= OP_CBO_INVAL) cbo_ordered(record.core, item);
      if (item.req.op <= OP_CBO_FLUSH) cbo_responded(record.core, item);
    end

    // SC returns 0 exactly when it performed
    if ((item.req.op == OP_SC) && (record.rsp.status == RSP_OKAY)) begin
      if (item.performed != (record.rsp.data == 64'd0)) begin
        fail($sformatf(
             "%s SC tag %0d returns %0d but %s",
             who(
                 gid
             ),
             item.req.tag,
             record.rsp.data,
             item.performed ? "performed" : "did not perform"
             ));
      end
    end

    // Bound on the response time
    if (cycle - item.accept_cycle > stat_max_latency) stat_max_latency = cycle - item.accept_cycle;
    if (cycle - item.accept_cycle > response_bound()) begin
      fail($sformatf(
           "%s %s tag %0d at 0x%0x took %0d cycles, more than the bound of %0d",
           who(
               gid
           ),
           item.req.op.name(),
           item.req.tag,
           item.req.addr,
           cycle - item.accept_cycle,
           response_bound()
           ));
    end
    if (in_region(item.req.addr, StreamBase)) begin
      stream_outstanding[record.core]--;
      if (misses_in_flight[record.core] > 0) misses_in_flight[record.core]--;
    end
    outstanding[gid].delete(index);
  endfunction

  // A write to memory by another master, made while no cache holds the line
  function automatic void external_write(longint unsigned word, logic [63:0] data);
    axi_mem[word] = data;
    axi_poison[word] = 1'b0;
    shadow[word] = data;
    shadow_poison[word] = 1'b0;
    unknown.delete(word);
  endfunction

  // Words whose latest value an invalidating maintenance operation may discard
  function automatic void forget_unwritten();
    foreach (shadow[word]) begin
      if (shadow[word] !== memory_word(word)) unknown[word] = 8'hff;
    end
  endfunction

  // Memory against the latest value of every word written, skipping unknown and poisoned bytes
  function automatic int unsigned check_memory_image(string when);
    int unsigned mismatches;
    mismatches = 0;
    foreach (shadow[word]) begin
      logic [63:0] mask;
      logic [ 7:0] lost;
      lost = unknown_bytes(word);
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        mask[byte_index*8+:8] = lost[byte_index] ? 8'h00 : 8'hff;
      end
      if (shadow_poison.exists(word) && shadow_poison[word]) mask = '0;
      if (((memory_word(word) ^ shadow[word]) & mask) != 0) begin
        mismatches++;
        if (mismatches <= 8) begin
          fail($sformatf(
               "%s: memory word 0x%0x holds 0x%016x, its latest value is 0x%016x",
               when,
               word,
               memory_word(
                   word
               ),
               shadow[word]
               ));
        end
      end
    end
    if (mismatches > 8) fail($sformatf("%s: %0d memory words differ in all", when, mismatches));
    return mismatches;
  endfunction

  // Lines whose write-back failed lose their value
  function automatic void lose_line(longint unsigned line);
    for (int word = 0; word < WordsPerLine; word++) begin
      unknown[line*WordsPerLine+word] = 8'hff;
    end
  endfunction

  // Drain the cycle's events in witness order. Commits come first and each L1's perform events
  // follow in slot order, which merges the bus order and every processor's order into one total
  // order as in "Cache for Multi-Threaded Processors on a Split-Transaction Bus", section 3.4.
  initial tracing = $value$plusargs("trace_line=%h", trace_line);

  always @(negedge clk_i) begin
    if (!rst_ni) begin
      if (!in_reset) note("checker: reset, resynchronising with memory");
      if (!in_reset && (stat_responses > 0)) lock_count_valid = 1'b0;
      in_reset = 1'b1;
    end else begin
      if (in_reset) restart();
      in_reset = 1'b0;
      while (accept_queue.size() > 0) accept(accept_queue.pop_front());
      while (commit_queue.size() > 0) commit(commit_queue.pop_front().commit);
      perf_queue.sort with (item.core * PerfSlots + item.slot);
      while (perf_queue.size() > 0) perform(perf_queue.pop_front());
      while (beat_queue.size() > 0) beat(beat_queue.pop_front().beat);
      rsp_queue.sort with (item.core);
      while (rsp_queue.size() > 0) respond(rsp_queue.pop_front());
      while (lost_line_queue.size() > 0) lose_line(lost_line_queue.pop_front());
      if ((total_outstanding() > 0) && (cycle - last_progress > watchdog_cycles)) begin
        report_outstanding();
        $display("checker: %0d responses and %0d commits before the hang", stat_responses,
                 stat_commits);
        $fatal(1, "[%0d] watchdog: no response for %0d cycles with %0d requests outstanding",
               cycle, watchdog_cycles, total_outstanding());
      end
      if (total_outstanding() == 0) last_progress = cycle;
      if (cycle % 256 == 0) check_late();
      if (cycle % 5000 == 0) begin
        $display("[%0d] progress: %0d responses, %0d outstanding, %0d commits, %0d errors", cycle,
                 stat_responses, total_outstanding(), stat_commits, errors);
      end
      if (end_requested && !end_done) begin
        final_check();
        end_done = 1'b1;
      end
    end
  end

  // Requests still waiting past the bound
  function automatic void check_late();
    for (int gid = 0; gid < MaxThreads; gid++) begin
      for (int index = 0; index < outstanding[gid].size(); index++) begin
        if (!outstanding[gid][index].late &&
            (cycle - outstanding[gid][index].accept_cycle > response_bound())) begin
          fail($sformatf(
               "%s %s tag %0d at 0x%0x has waited %0d cycles, more than the bound of %0d",
               who(
                   gid
               ),
               outstanding[gid][index].req.op.name(),
               outstanding[gid][index].req.tag,
               outstanding[gid][index].req.addr,
               cycle - outstanding[gid][index].accept_cycle,
               response_bound()
               ));
          outstanding[gid][index].late = 1'b1;
        end
      end
    end
  endfunction

  function automatic int unsigned total_outstanding();
    int unsigned count;
    count = 0;
    for (int gid = 0; gid < MaxThreads; gid++) count += outstanding[gid].size();
    return count;
  endfunction

  function automatic void report_outstanding();
    for (int gid = 0; gid < MaxThreads; gid++) begin
      for (int index = 0; index < outstanding[gid].size(); index++) begin
        dv_req_t item;
        item = outstanding[gid][index];
        $display("  outstanding: %s tag %0d %s addr 0x%0x be %02x since cycle %0d", who(gid),
                 item.req.tag, item.req.op.name(), item.req.addr, item.req.be, item.accept_cycle);
      end
    end
  endfunction

  // End of test: nothing left unanswered or unperformed
  function automatic void final_check();
    if (total_outstanding() > 0) begin
      report_outstanding();
      fail($sformatf("%0d requests never got a response", total_outstanding()));
    end
    for (int gid = 0; gid < MaxThreads; gid++) begin
      for (int index = 0; index < pending_stores[gid].size(); index++) begin
        if (!pending_stores[gid][index].will_drop &&
            !pending_stores[gid][index].maybe_performed) begin
          fail(
              $sformatf(
              "store by %s to word 0x%0x never performed", who(gid), pending_stores[gid][index].word
              ));
        end
      end
    end
    $display(
        "%s",
        $sformatf(
            {"checker: %0d responses, %0d loads checked (%0d forwarded), %0d stores performed, ",
             "%0d commits, %0d kills, %0d beats"}, stat_responses, stat_loads, stat_forwarded,
              stat_stores, stat_commits, stat_kills, stat_beats));
    $display("checker: %0d store performs matched runs of more than one length, %0d %s",
             stat_open_runs, stat_skipped_stores, "stores left to an earlier perform");
    $display("checker: longest response time %0d cycles, bound %0d with AXI latency %0d",
             stat_max_latency, response_bound(), axi_max_latency);
    check_lock_counters();
    $display("%s", $sformatf({"checker: %0d SCs succeeded, %0d failed (%0d without a ",
                              "reservation, %0d of them checked for no bus request), %0d held ",
                              "to their window; %0d cleans and flushes matched memory, %0d ",
                              "superseded"}, sc_success_count, sc_fail_count, sc_must_fail_count,
                               sc_quiet_checks, sc_window_checks, cbo_memory_checks,
                               cbo_memory_skipped));
    $display("checker: %0d LRs answered from an MSHR after a younger request of their thread, %s",
             lr_passed_count, "without a window");
  endfunction

endmodule
