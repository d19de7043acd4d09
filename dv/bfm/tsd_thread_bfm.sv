// Hardware thread request source

module tsd_thread_bfm
  import tsd_pkg::*;
  import tsd_dv_pkg::*;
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

  dv_req_t item;
  bit has_item;
  int unsigned gap_left;
  logic [TagCount-1:0] tag_busy;
  longint unsigned stream_next;
  core_req_t last_lr;

  // Pick a line from one of the pools
  function automatic longint unsigned pick_line();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < mix_shared_pct) begin
      return (SharedBase >> OffsetW) + $urandom_range(shared_lines - 1);
    end
    pick -= mix_shared_pct;
    if (pick < mix_set_pct) begin
      // Lines of one set, more of them than ways, so they evict each other
      return (SetBase >> OffsetW) + Sets * $urandom_range(set_lines - 1) + 5;
    end
    pick -= mix_set_pct;
    if (pick < mix_error_pct) begin
      return ((($urandom_range(1) != 0) ? SlvErrBase : DecErrBase) >> OffsetW) + $urandom_range(7);
    end
    return (PrivateBase >> OffsetW) + Gid * 4096 + $urandom_range(private_lines - 1);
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
    pick = $urandom_range(99);

    // Fences of several kinds
    if (pick < mix_fence_pct) begin
      req = make_fence(fence_sets[$urandom_range(5)], fence_sets[$urandom_range(5)]);
      return req;
    end

    // Loads and stores of every size and alignment
    line   = pick_line();
    word   = (line < ((SharedBase >> OffsetW) + 64)) ? $urandom_range(1) : $urandom_range(7);
    size   = 1 << $urandom_range(3);
    offset = size * $urandom_range(8 / size - 1);
    op     = ($urandom_range(99) < mix_store_pct) ? OP_STORE : OP_LOAD;
    addr   = (line << OffsetW) + word * 8 + offset;
    req    = make_req(op, addr, be_of(size, offset), {$urandom, $urandom});

    // Malformed byte enables
    if (pick < mix_fence_pct + mix_bad_pct) begin
      req.be = ByteEnW'($urandom_range(255));
      if (be_legal(req.be)) req.be = 8'b0000_0110;
      req.addr[2:0] = '0;
    end else if (atomics_built && ($urandom_range(
            99
        ) < mix_atomic_pct) && (read_resp_of(
            addr
        ) == AxiOkay)) begin
      req = atomic_request(line, word);
    end
    return req;
  endfunction

  // AMOs, LR/SC pairs and cache-block operations
  function automatic core_req_t atomic_request(longint unsigned line, int unsigned word);
    core_req_t             req;
    longint unsigned       addr;
    int unsigned           offset;
    logic            [7:0] be;
    offset = 4 * $urandom_range(1);
    be     = ($urandom_range(1) != 0) ? 8'hff : be_of(4, offset);
    addr   = (line << OffsetW) + word * 8 + ((be == 8'hff) ? 0 : offset);
    case ($urandom_range(
        8
    ))
      0, 1, 2, 3: begin
        req = make_req(OP_AMO, addr, be, {$urandom, $urandom});
        req.amo_fn = amo_fn_e'($urandom_range(8));
        req.aq = $urandom_range(3) == 0;
        req.rl = $urandom_range(3) == 0;
      end
      4: begin
        req = make_req(OP_LR, addr, be, '0);
        last_lr = req;
      end
      5: begin
        req = (last_lr.op == OP_LR) ? last_lr : make_req(OP_LR, addr, be, '0);
        req.op = OP_SC;
        req.data = {$urandom, $urandom};
        last_lr.op = OP_LOAD;
      end
      6: req = make_req(OP_CBO_CLEAN, line << OffsetW, 8'hff, '0);
      7: req = make_req(OP_CBO_FLUSH, line << OffsetW, 8'hff, '0);
      default: req = make_req(OP_CBO_ZERO, line << OffsetW, 8'hff, '0);
    endcase
    return req;
  endfunction

  // Stream of loads to lines no other thread touches
  function automatic core_req_t stream_request();
    core_req_t       req;
    longint unsigned addr;
    addr = StreamBase + ((longint'(Gid) << 20) + Gid * stream_skew + stream_next) * LineBytes;
    req  = make_req(OP_LOAD, addr, 8'hff, '0);
    stream_next++;
    return req;
  endfunction

  // Mostly hits to a warm set of lines, with a share of misses to new lines
  function automatic core_req_t hit_request();
    core_req_t       req;
    core_op_e        op;
    longint unsigned addr;
    // Keep the core's misses at the target, or draw them at a fixed share when one is given
    if ((hit_mix_misses == 0) ? (misses_in_flight[CoreIndex] < miss_target) : ($urandom_range(
            63
        ) < hit_mix_misses)) begin
      misses_in_flight[CoreIndex]++;
      addr = StreamBase + ((longint'(Gid) << 20) + stream_next) * LineBytes;
      req  = make_req(OP_LOAD, addr, 8'hff, '0);
      stream_next++;
    end else begin
      op   = ($urandom_range(99) < 30) ? OP_STORE : OP_LOAD;
      addr = warm_line(Gid, $urandom_range(7)) * LineBytes + $urandom_range(7) * 8;
      req  = make_req(op, addr, 8'hff, {$urandom, $urandom});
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
      if (has_item) script[Gid].push_front(item);
      has_item = 1'b0;
      thread_has_item[Gid] = 1'b0;
      offer_valid_o <= 1'b0;
      tag_busy = '0;
      thread_outstanding[Gid] = 0;
      gap_left = 0;
    end else begin
      // Free tags of answered requests
      if (rsp_valid_i && (rsp_i.thread == ThreadW'(ThreadIndex)) && tag_busy[rsp_i.tag]) begin
        tag_busy[rsp_i.tag] = 1'b0;
        thread_outstanding[Gid]--;
      end

      // Record the request taken at this edge
      if (taken_i && offer_valid_o) begin
        item.req = offer_o;
        item.accept_cycle = cycle;
        item.seq = issue_seq++;
        last_activity = cycle;
        if (first_accept[Gid] < 0) first_accept[Gid] = cycle;
        accept_queue.push_back(item);
        tag_busy[offer_o.tag] = 1'b1;
        thread_outstanding[Gid]++;
        has_item = 1'b0;
      end

      // Fetch the next request
      if (!has_item) begin
        if (script[Gid].size() > 0) begin
          item = script[Gid].pop_front();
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
            item.gap = ($urandom_range(3) == 0) ? $urandom_range(mix_gap_max) : 0;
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

      thread_has_item[Gid] = has_item;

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
