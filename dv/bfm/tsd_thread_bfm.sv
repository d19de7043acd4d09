// Hardware thread request source

module tsd_thread_bfm
  import tsd_pkg::*;
  import tsd_dv_pkg::*;
  import tsd_stim_pkg::*;
#(
    parameter int unsigned CoreIndex   = 0,
    parameter int unsigned ThreadIndex = 0
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      taken_i,
    input  logic      rsp_valid_i,
    input  core_rsp_t rsp_i,
    output logic      offer_valid_o,
    output core_req_t offer_o
);

  localparam int unsigned Gid = CoreIndex * ThreadsPerCore + ThreadIndex;
  localparam int unsigned StimStream = StreamThread + Gid;

  dv_req_t item;
  bit has_item;
  int unsigned gap_left;
  logic [TagCount-1:0] tag_busy;
  longint unsigned stream_next;
  core_req_t last_lr;
  core_req_t pending_sc;
  bit pending_sc_valid;

  // Lock loop: test with loads, take with LR and SC, bump the counter, release
  typedef enum int unsigned {
    LockOff,
    LockTest,
    LockLr,
    LockSc,
    LockRead,
    LockWrite,
    LockRelease
  } lock_step_e;

  lock_step_e lock_step;
  lock_step_e item_step;
  bit lock_wait;
  bit lock_give_up;
  logic [ReqTagW-1:0] lock_tag;
  logic [63:0] lock_count;
  int unsigned lock_index;
  int unsigned lock_spins;
  int unsigned lock_taken;

  // Requests taken, printed with +stim_log to compare runs
  bit stim_log;
  longint unsigned stim_count;

  initial stim_log = $test$plusargs("stim_log");

  // Pick a line from one of the pools
  function automatic longint unsigned pick_line();
    int unsigned pick;
    pick = stim_range(StimStream, 99);
    if (pick < mix_shared_pct) begin
      return (SharedBase >> OffsetW) + stim_range(StimStream, shared_lines - 1);
    end
    pick -= mix_shared_pct;
    if (pick < mix_set_pct) begin
      // Lines of one set, more of them than ways, so they evict each other
      return (SetBase >> OffsetW) + Sets * stim_range(StimStream, set_lines - 1) + 5;
    end
    pick -= mix_set_pct;
    if (pick < mix_error_pct) begin
      longint unsigned base;
      base = (stim_range(StimStream, 1) != 0) ? SlvErrBase : DecErrBase;
      return (base >> OffsetW) + stim_range(StimStream, 7);
    end
    return (PrivateBase >> OffsetW) + Gid * 4096 + stim_range(StimStream, private_lines - 1);
  endfunction

  // Build one random request of the mix
  function automatic core_req_t random_request();
    core_req_t             req;
    core_op_e              op;
    int unsigned           pick;
    int unsigned           size;
    int unsigned           offset;
    int unsigned           word;
    longint unsigned       line;
    longint unsigned       addr;
    logic            [3:0] fence_sets[6];
    fence_sets = '{4'b0011, 4'b0001, 4'b0010, 4'b0011, 4'b1111, 4'b0011};
    pick = stim_range(StimStream, 99);

    // Lock loops
    if (atomics_built && (stim_range(StimStream, 99) < mix_lock_pct)) begin
      start_lock(1'b1);
      return lock_request();
    end

    // Fences of several kinds
    if (pick < mix_fence_pct) begin
      int unsigned predecessor;
      predecessor = stim_range(StimStream, 5);
      req = make_fence(fence_sets[predecessor], fence_sets[stim_range(StimStream, 5)]);
      return req;
    end

    // Loads and stores of every size and alignment
    line   = pick_line();
    word   = (line < ((SharedBase >> OffsetW) + 64)) ? stim_range(StimStream, 1) : stim_range(StimStream, 7);
    size   = 1 << stim_range(StimStream, 3);
    offset = size * stim_range(StimStream, 8 / size - 1);
    op     = (stim_range(StimStream, 99) < mix_store_pct) ? OP_STORE : OP_LOAD;
    addr   = (line << OffsetW) + word * 8 + offset;
    req    = make_req(op, addr, be_of(size, offset), stim_dword(StimStream));

    // Malformed byte enables
    if (pick < mix_fence_pct + mix_bad_pct) begin
      req.be = ByteEnW'(stim_range(StimStream, 255));
      if (be_legal(req.be)) req.be = 8'b0000_0110;
      req.addr[2:0] = '0;
    end else if (atomics_built && (stim_range(StimStream, 99) < mix_atomic_pct)) begin
      core_req_t atomic;
      atomic = atomic_request(line, word);

      // A failing line takes only AMOs and LRs, which must answer RSP_ERROR
      if (read_resp_of(addr) == AxiOkay) begin
        req = atomic;
      end else begin
        pending_sc_valid = 1'b0;
        last_lr.op = OP_LOAD;
        if ((atomic.op == OP_AMO) || (atomic.op == OP_LR)) req = atomic;
      end
    end
    return req;
  endfunction

  // AMOs, LR/SC pairs, ordered operations and cache-block operations
  function automatic core_req_t atomic_request(longint unsigned line, int unsigned word);
    core_req_t             req;
    longint unsigned       addr;
    int unsigned           offset;
    logic            [7:0] be;
    int unsigned           pick;
    offset = 4 * stim_range(StimStream, 1);
    be     = (stim_range(StimStream, 1) != 0) ? 8'hff : be_of(4, offset);
    addr   = (line << OffsetW) + word * 8 + ((be == 8'hff) ? 0 : offset);
    pick   = stim_range(StimStream, 12);
    if (!mix_cbos && (pick >= 7) && (pick <= 10)) pick = pick - 7;
    case (pick)
      0, 1, 2, 3: begin
        req = make_req(OP_AMO, addr, be, stim_dword(StimStream));
        req.amo_fn = amo_fn_e'(stim_range(StimStream, 8));
        req.aq = stim_range(StimStream, 3) == 0;
        req.rl = stim_range(StimStream, 3) == 0;
      end
      4: begin
        req = make_req(OP_LR, addr, be, '0);
        req.aq = stim_range(StimStream, 3) == 0;
        last_lr = req;
      end
      5: begin
        req = (last_lr.op == OP_LR) ? last_lr : make_req(OP_LR, addr, be, '0);
        req.op = OP_SC;
        req.data = stim_dword(StimStream);
        req.aq = 1'b0;
        req.rl = stim_range(StimStream, 3) == 0;
        last_lr.op = OP_LOAD;
      end
      6: begin
        // LR with its SC next, which the window must let succeed
        req = make_req(OP_LR, addr, be, '0);
        pending_sc = req;
        pending_sc.op = OP_SC;
        pending_sc.data = stim_dword(StimStream);
        pending_sc_valid = 1'b1;
      end
      7:  req = make_req(OP_CBO_CLEAN, line << OffsetW, 8'hff, '0);
      8:  req = make_req(OP_CBO_FLUSH, line << OffsetW, 8'hff, '0);
      9:  req = make_req(OP_CBO_INVAL, line << OffsetW, 8'hff, '0);
      10: req = make_req(OP_CBO_ZERO, line << OffsetW, 8'hff, '0);
      11: begin
        req = make_req(OP_STORE, addr, be, stim_dword(StimStream));
        req.rl = 1'b1;
      end
      default: begin
        req = make_req(OP_LOAD, addr, be, '0);
        req.aq = 1'b1;
      end
    endcase
    return req;
  endfunction

  // Next step of the lock loop; the steps that decide the next one wait for their response
  function automatic core_req_t lock_request();
    core_req_t       req;
    longint unsigned lock_addr;
    longint unsigned counter_addr;
    lock_addr = lock_word(lock_index) << 3;
    counter_addr = lock_counter_word(lock_index) << 3;
    item_step = lock_step;
    case (lock_step)
      LockTest: req = make_req(OP_LOAD, lock_addr, 8'hff, '0);
      LockLr: begin
        req = make_req(OP_LR, lock_addr, 8'hff, '0);
        req.aq = 1'b1;
      end
      LockSc: req = make_req(OP_SC, lock_addr, 8'hff, 64'(Gid + 1));
      LockRead: req = make_req(OP_LOAD, counter_addr, 8'hff, '0);
      LockWrite: req = make_req(OP_STORE, counter_addr, 8'hff, lock_count + 1);
      default: begin
        if (lock_taken[0]) begin
          req = make_req(OP_AMO, lock_addr, 8'hff, '0);
          req.amo_fn = AMO_SWAP;
        end else begin
          req = make_req(OP_STORE, lock_addr, 8'hff, '0);
        end
        req.rl = 1'b1;
      end
    endcase
    return req;
  endfunction

  function automatic void start_lock(bit give_up);
    lock_step = LockTest;
    lock_give_up = give_up;
    lock_index = stim_range(StimStream, lock_lines - 1);
    lock_spins = 0;
  endfunction

  // Take the answer of a lock step and choose the next step
  function automatic void lock_answer(core_rsp_t rsp);
    lock_wait = 1'b0;
    if (rsp.status != RSP_OKAY) begin
      fail($sformatf(
           "lock step %s of core %0d thread %0d answered %s",
           lock_step.name(),
           CoreIndex,
           ThreadIndex,
           rsp.status.name()
           ));
      lock_step = LockOff;
      return;
    end
    case (lock_step)
      LockTest, LockLr: begin
        if (rsp.data == '0) begin
          lock_step = (lock_step == LockTest) ? LockLr : LockSc;
        end else begin
          lock_step = LockTest;
          lock_spins++;
        end
      end
      LockSc: begin
        if (rsp.data == '0) begin
          lock_step = LockRead;
          lock_taken++;
          lock_acquired[lock_index]++;
        end else begin
          lock_step = LockTest;
          lock_spins++;
        end
      end
      LockRead: begin
        lock_count = rsp.data;
        lock_step  = LockWrite;
      end
      default: begin
        if (rsp.data != 64'(Gid + 1)) begin
          fail($sformatf(
               "core %0d thread %0d released lock %0d holding 0x%0x, not its own id",
               CoreIndex,
               ThreadIndex,
               lock_index,
               rsp.data
               ));
        end
        lock_step = LockOff;
      end
    endcase
    if ((lock_step == LockTest) && (lock_spins > lock_spin_limit)) begin
      if (!lock_give_up) begin
        fail($sformatf(
             "core %0d thread %0d did not take lock %0d in %0d tries",
             CoreIndex,
             ThreadIndex,
             lock_index,
             lock_spins
             ));
      end
      lock_step = LockOff;
    end
  endfunction

  // Stream of loads to lines no other thread touches
  function automatic core_req_t stream_request();
    core_req_t       req;
    longint unsigned addr;
    addr = StreamBase + ((longint'(Gid) << 20) + Gid * stream_skew + stream_offset + stream_next) *
        LineBytes;
    if (stream_shared && (ThreadIndex % 2 == 1)) begin
      addr = StreamBase + ((longint'(MaxThreads + ThreadIndex) << 20) + stream_offset +
                           stream_next) * LineBytes;
    end
    req  = make_req(OP_LOAD, addr, 8'hff, '0);
    if (stream_shared && stream_shared_store && (ThreadIndex % 2 == 1)) begin
      req = make_req(OP_STORE, addr, 8'hff, stim_dword(StimStream));
    end
    stream_next++;
    return req;
  endfunction

  // Mostly hits to a warm set of lines, with a share of misses to new lines
  function automatic core_req_t hit_request();
    core_req_t       req;
    core_op_e        op;
    longint unsigned addr;
    // Keep the core's misses at the target, or draw them at a fixed share when one is given
    if ((hit_mix_misses == 0) ? (misses_in_flight[CoreIndex] < miss_target) :
                                (stim_range(StimStream, 63) < hit_mix_misses)) begin
      misses_in_flight[CoreIndex]++;
      addr = StreamBase + ((longint'(Gid) << 20) + stream_next) * LineBytes;
      req  = make_req(OP_LOAD, addr, 8'hff, '0);
      stream_next++;
    end else begin
      op   = (stim_range(StimStream, 99) < 30) ? OP_STORE : OP_LOAD;
      addr = warm_line(Gid, stim_range(StimStream, 7)) * LineBytes;
      addr += stim_range(StimStream, 7) * 8;
      req  = make_req(op, addr, 8'hff, stim_dword(StimStream));
    end
    return req;
  endfunction

  function automatic int first_free_tag(logic [TagCount-1:0] busy);
    for (int tag = 0; tag < TagCount; tag++) begin
      if (!busy[tag]) return tag;
    end
    return -1;
  endfunction

  // Offer, accept and retire requests
  always @(posedge clk_i or negedge rst_ni) begin
    int tag;
    if (!rst_ni) begin
      // Return an offer not taken before the reset, to be offered again after it
      if (has_item && (item_step == LockOff)) script[Gid].push_front(item);
      has_item = 1'b0;
      thread_has_item[Gid] = 1'b0;
      offer_valid_o <= 1'b0;
      tag_busy = '0;
      thread_outstanding[Gid] = 0;
      gap_left = 0;
      pending_sc_valid = 1'b0;
      last_lr = '0;
      lock_step = LockOff;
      item_step = LockOff;
      lock_wait = 1'b0;
      lock_taken = 0;

      // Locks start free, and a reset drops every cached copy of them
      if (Gid == 0) begin
        for (int lock = 0; lock < lock_lines; lock++) axi_mem[lock_word(lock)] = '0;
      end
    end else begin
      // Free tags of answered requests
      if (rsp_valid_i && (rsp_i.thread == ThreadW'(ThreadIndex)) && tag_busy[rsp_i.tag]) begin
        tag_busy[rsp_i.tag] = 1'b0;
        thread_outstanding[Gid]--;
        if (lock_wait && (rsp_i.tag == lock_tag)) lock_answer(rsp_i);
      end

      // Record the request taken at this edge
      if (taken_i && offer_valid_o) begin
        item.req = offer_o;
        item.accept_cycle = cycle;
        item.seq = issue_seq++;
        if (stim_log) begin
          $display("stim core %0d thread %0d request %0d cycle %0d %s fn %0d aq %0d rl %0d fence %h %h addr %h be %h data %h",
                   CoreIndex, ThreadIndex, stim_count, cycle, offer_o.op.name(), offer_o.amo_fn,
                   offer_o.aq, offer_o.rl, offer_o.fence_pred, offer_o.fence_succ, offer_o.addr,
                   offer_o.be, offer_o.data);
        end
        stim_count++;
        last_activity = cycle;
        if (first_accept[Gid] < 0) first_accept[Gid] = cycle;
        accept_queue.push_back(item);
        tag_busy[offer_o.tag] = 1'b1;
        thread_outstanding[Gid]++;
        has_item = 1'b0;
        if (item_step != LockOff) begin
          if ((item_step == LockWrite) || ((item_step == LockRelease) && (offer_o.op == OP_STORE))) begin
            lock_step = (item_step == LockWrite) ? LockRelease : LockOff;
          end else begin
            lock_wait = 1'b1;
            lock_tag  = offer_o.tag;
          end
          item_step = LockOff;
        end
      end

      // Fetch the next request
      if (!has_item) begin
        item_step = LockOff;
        if (lock_step != LockOff) begin
          if (!lock_wait) begin
            item = empty_item();
            item.req = lock_request();
            item.gap = ((lock_step == LockTest) && (lock_spins > 0)) ? stim_range(StimStream, 4) : 0;
            has_item = 1'b1;
          end
        end else if (script[Gid].size() > 0) begin
          item = script[Gid].pop_front();
          has_item = 1'b1;
        end else if (pending_sc_valid) begin
          item = empty_item();
          item.req = pending_sc;
          pending_sc_valid = 1'b0;
          has_item = 1'b1;
        end else if ((random_left[Gid] > 0) && (gen_mode[Gid] == GenLock)) begin
          random_left[Gid]--;
          start_lock(1'b0);
          item = empty_item();
          item.req = lock_request();
          has_item = 1'b1;
        end else if (random_left[Gid] > 0) begin
          random_left[Gid]--;
          item = empty_item();
          case (gen_mode[Gid])
            GenStream: item.req = stream_request();
            GenHits:   item.req = hit_request();
            default:   item.req = random_request();
          endcase
          if (gen_mode[Gid] == GenMix) begin
            item.gap = (stim_range(StimStream, 3) == 0) ? stim_range(StimStream, mix_gap_max) : 0;
          end
          has_item = 1'b1;
        end
        item.core = CoreIndex;
        item.thread = ThreadIndex;
        item.req.thread = ThreadW'(ThreadIndex);
        gap_left = item.gap;
      end else if (gap_left > 0) begin
        gap_left--;
      end

      thread_has_item[Gid] = has_item || (lock_step != LockOff) || pending_sc_valid;

      // Present it once its gap is over and a tag is free
      tag = first_free_tag(tag_busy);
      if (has_item && (gap_left == 0) && (tag >= 0) &&
          (!item.wait_idle || (thread_outstanding[Gid] == 0))) begin
        offer_valid_o <= 1'b1;
        offer_o <= item.req;
        offer_o.tag <= ReqTagW'(tag);
      end else begin
        offer_valid_o <= 1'b0;
      end
    end
  end

endmodule
