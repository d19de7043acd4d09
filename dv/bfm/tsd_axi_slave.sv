// AXI4 memory slave

module tsd_axi_slave
  import tsd_pkg::*;
  import tsd_dv_pkg::*;
  import tsd_stim_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Write address
    input  logic [  AxiIdW-1:0] awid_i,
    input  logic [AxiAddrW-1:0] awaddr_i,
    input  logic [         7:0] awlen_i,
    input  logic [         2:0] awsize_i,
    input  logic [         1:0] awburst_i,
    input  logic                awlock_i,
    input  logic [         3:0] awcache_i,
    input  logic [         2:0] awprot_i,
    input  logic [         3:0] awqos_i,
    input  logic                awvalid_i,
    output logic                awready_o,

    // Write data
    input  logic [AxiDataW-1:0] wdata_i,
    input  logic [AxiStrbW-1:0] wstrb_i,
    input  logic                wlast_i,
    input  logic [AxiUserW-1:0] wuser_i,
    input  logic                wvalid_i,
    output logic                wready_o,

    // Write response
    output logic [AxiIdW-1:0] bid_o,
    output logic [       1:0] bresp_o,
    output logic              bvalid_o,
    input  logic              bready_i,

    // Read address
    input  logic [  AxiIdW-1:0] arid_i,
    input  logic [AxiAddrW-1:0] araddr_i,
    input  logic [         7:0] arlen_i,
    input  logic [         2:0] arsize_i,
    input  logic [         1:0] arburst_i,
    input  logic                arlock_i,
    input  logic [         3:0] arcache_i,
    input  logic [         2:0] arprot_i,
    input  logic [         3:0] arqos_i,
    input  logic                arvalid_i,
    output logic                arready_o,

    // Read data
    output logic [  AxiIdW-1:0] rid_o,
    output logic [AxiDataW-1:0] rdata_o,
    output logic [         1:0] rresp_o,
    output logic                rlast_o,
    output logic [AxiUserW-1:0] ruser_o,
    output logic                rvalid_o,
    input  logic                rready_i
);

  localparam int unsigned BeatBytes = AxiDataW / 8;

  typedef struct {
    logic [AxiIdW-1:0] id;
    longint unsigned   addr;
    int unsigned       len;
    int unsigned       beat;
    longint            due;
    longint            start;
  } burst_t;

  typedef struct {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic [AxiUserW-1:0] user;
    logic                last;
  } wbeat_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
    longint            due;
    longint unsigned   line;
    longint            start;
  } bresp_t;

  burst_t                                         read_pending [$];
  burst_t                                         write_pending[$];
  wbeat_t                                         wbeat_queue  [$];
  bresp_t                                         bresp_pending[$];
  int                                             read_current;
  longint unsigned                                b_line;
  longint                                         b_start;
  bit                                             busy_lines   [longint unsigned];

  // Held handshakes, compared cycle to cycle
  logic            [      AxiIdW+AxiAddrW+13-1:0] ar_held;
  logic            [      AxiIdW+AxiAddrW+13-1:0] aw_held;
  logic                                           ar_waiting;
  logic                                           aw_waiting;
  logic                                           w_waiting;
  logic            [AxiDataW+AxiStrbW+AxiUserW:0] w_held;

  function automatic int unsigned latency();
    if (axi_fixed) return axi_fixed_latency;
    return stim_range(StreamAxi, axi_lat_max, axi_lat_min);
  endfunction

  function automatic bit chance(int unsigned percent);
    return stim_range(StreamAxi, 99) < percent;
  endfunction

  // Burst beat address for INCR bursts
  function automatic longint unsigned beat_addr(burst_t burst);
    longint unsigned size_bytes;
    size_bytes = BeatBytes;
    return ((burst.addr / size_bytes) + burst.beat) * size_bytes;
  endfunction

  // Read beat data from the sparse memory
  function automatic void read_beat(burst_t burst, output logic [AxiDataW-1:0] data,
                                    output logic [AxiUserW-1:0] user, output logic [1:0] resp);
    longint unsigned addr;
    addr = beat_addr(burst);
    resp = beat_resp_of(addr);
    if (axi_read_error_once.exists(addr >> OffsetW)) resp = axi_read_error_once[addr>>OffsetW];
    for (int word = 0; word < AxiDataW / 64; word++) begin
      longint unsigned index;
      index = (addr >> 3) + word;
      data[word*64+:64] = (resp == AxiOkay) ? memory_word(index) : 64'hdead_beef_dead_beef;
      user[word] = (resp == AxiOkay) && read_poisoned(index);
    end
  endfunction

  // Apply one write beat, bytes by strobe
  function automatic void write_beat(longint unsigned addr, wbeat_t beat);
    for (int word = 0; word < AxiDataW / 64; word++) begin
      longint unsigned index;
      logic [63:0] value;
      index = (addr >> 3) + word;
      value = memory_word(index);
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        if (beat.strb[word*8+byte_index]) begin
          value[byte_index*8+:8] = beat.data[word*64+byte_index*8+:8];
        end
      end
      axi_mem[index] = value;
      if (beat.strb[word*8+:8] == 8'hff) axi_poison[index] = beat.user[word];
      if ((trace_line >= 0) && ((index / WordsPerLine) == trace_line) && beat.strb[word*8+:8]) begin
        $display("trace [%0d] AXI writes word %0d strobe %02x: 0x%016x", cycle,
                 index % WordsPerLine, beat.strb[word*8+:8], value);
      end
    end
  endfunction

  // Every burst is one line with the attributes of the interface. Compare with case equality,
  // so an attribute left floating or unknown fails in a four-state simulator as well.
  function automatic void check_burst(string kind, longint unsigned addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst, logic lock,
                                      logic [3:0] cache, logic [2:0] prot, logic [3:0] qos);
    if ((addr[OffsetW-1:0] != 0) || (len !== 8'd1) || (size !== 3'd5) || (burst !== 2'b01) ||
        (lock !== 1'b0) || (cache !== 4'b0011) || (prot !== 3'b000) || (qos !== 4'd0)) begin
      fail($sformatf(
           {
             "AXI %s burst at 0x%0x len %0d size %0d burst %0d lock %0d cache %b ",
             "prot %0d qos %0d is not one line"
           },
           kind,
           addr,
           len,
           size,
           burst,
           lock,
           cache,
           prot,
           qos
           ));
    end
    if (busy_lines.exists(addr >> OffsetW)) begin
      fail($sformatf(
           "AXI %s burst to line 0x%0x while another burst to it is outstanding",
           kind,
           addr >> OffsetW
           ));
    end
    busy_lines[addr>>OffsetW] = 1'b1;
  endfunction

  function automatic void burst_done(longint unsigned line, longint start);
    busy_lines.delete(line);
    if (cycle - start > axi_max_latency) axi_max_latency = cycle - start;
  endfunction

  // Pick the next read beat to present, oldest per ID first
  function automatic int pick_read();
    int choice;
    int eligible[$];
    for (int index = 0; index < read_pending.size(); index++) begin
      bit older_same_id;
      older_same_id = 1'b0;
      for (int older = 0; older < index; older++) begin
        if (read_pending[older].id == read_pending[index].id) older_same_id = 1'b1;
      end
      if (!older_same_id && (read_pending[index].due <= cycle)) eligible.push_back(index);
    end
    if (eligible.size() == 0) return -1;
    if (axi_fixed) return eligible[0];
    choice = eligible[stim_range(StreamAxi, eligible.size()-1)];
    return choice;
  endfunction

  function automatic int pick_bresp();
    for (int index = 0; index < bresp_pending.size(); index++) begin
      bit older_same_id;
      older_same_id = 1'b0;
      for (int older = 0; older < index; older++) begin
        if (bresp_pending[older].id == bresp_pending[index].id) older_same_id = 1'b1;
      end
      if (!older_same_id && (bresp_pending[index].due <= cycle)) return index;
    end
    return -1;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o  <= 1'b0;
      rvalid_o  <= 1'b0;
      rlast_o   <= 1'b0;
      bid_o     <= '0;
      bresp_o   <= '0;
      rid_o     <= '0;
      rdata_o   <= '0;
      rresp_o   <= '0;
      ruser_o   <= '0;
      read_pending.delete();
      busy_lines.delete();
      write_pending.delete();
      wbeat_queue.delete();
      bresp_pending.delete();
      read_current = -1;
      ar_waiting <= 1'b0;
      aw_waiting <= 1'b0;
      w_waiting  <= 1'b0;
    end else begin
      // Check the master holds what it offers
      if (ar_waiting && !(arvalid_i && ({arid_i, araddr_i, arlen_i, arsize_i, arburst_i} ==
                                         ar_held))) begin
        fail("AXI read address changed or dropped before ARREADY");
      end
      if (aw_waiting && !(awvalid_i && ({awid_i, awaddr_i, awlen_i, awsize_i, awburst_i} ==
                                         aw_held))) begin
        fail("AXI write address changed or dropped before AWREADY");
      end
      if (w_waiting && !(wvalid_i && ({wdata_i, wstrb_i, wuser_i, wlast_i} == w_held))) begin
        fail("AXI write data changed or dropped before WREADY");
      end
      ar_waiting <= arvalid_i && !arready_o;
      ar_held <= {arid_i, araddr_i, arlen_i, arsize_i, arburst_i};
      aw_waiting <= awvalid_i && !awready_o;
      aw_held <= {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i};
      w_waiting <= wvalid_i && !wready_o;
      w_held <= {wdata_i, wstrb_i, wuser_i, wlast_i};

      // Read address
      if (arvalid_i && arready_o) begin
        burst_t burst;
        check_burst("read", araddr_i, arlen_i, arsize_i, arburst_i, arlock_i, arcache_i, arprot_i,
                    arqos_i);
        burst.start = cycle;
        burst.id = arid_i;
        burst.addr = araddr_i;
        burst.len = arlen_i;
        burst.beat = 0;
        burst.due = cycle + latency();
        read_pending.push_back(burst);
        axi_reads++;
        if (axi_reads_of_line.exists(burst.addr >> OffsetW))
          axi_reads_of_line[burst.addr>>OffsetW]++;
        else axi_reads_of_line[burst.addr>>OffsetW] = 1;
      end

      // Write address and data
      if (awvalid_i && awready_o) begin
        burst_t burst;
        check_burst("write", awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i, awcache_i, awprot_i,
                    awqos_i);
        burst.start = cycle;
        burst.id = awid_i;
        burst.addr = awaddr_i;
        burst.len = awlen_i;
        burst.beat = 0;
        burst.due = 0;
        write_pending.push_back(burst);
      end
      if (wvalid_i && wready_o) begin
        wbeat_t beat;
        beat.data = wdata_i;
        beat.strb = wstrb_i;
        beat.user = wuser_i;
        beat.last = wlast_i;
        wbeat_queue.push_back(beat);
        if (wstrb_i != '1) fail("AXI write strobes are not all ones");
      end

      // Complete a write once its address and all its beats are in
      if ((write_pending.size() > 0) && (wbeat_queue.size() > write_pending[0].len)) begin
        burst_t burst;
        bresp_t response;
        burst = write_pending.pop_front();
        response.resp = write_resp_of(burst.addr);
        if (axi_write_error_once.exists(burst.addr >> OffsetW)) begin
          response.resp = axi_write_error_once[burst.addr>>OffsetW];
          axi_write_error_once.delete(burst.addr >> OffsetW);
        end
        if (axi_writes_of_line.exists(burst.addr >> OffsetW))
          axi_writes_of_line[burst.addr>>OffsetW]++;
        else axi_writes_of_line[burst.addr>>OffsetW] = 1;
        for (int beat = 0; beat <= burst.len; beat++) begin
          wbeat_t data_beat;
          data_beat = wbeat_queue.pop_front();
          if (data_beat.last != (beat == burst.len)) begin
            fail($sformatf("AXI WLAST wrong on beat %0d of %0d", beat, burst.len + 1));
          end
          burst.beat = beat;
          if (response.resp == AxiOkay) write_beat(beat_addr(burst), data_beat);
        end
        if (response.resp != AxiOkay) lost_line_queue.push_back(burst.addr >> OffsetW);
        response.id = burst.id;
        response.line = burst.addr >> OffsetW;
        response.start = burst.start;
        if (axi_bresp_delay > 0) response.due = cycle + axi_bresp_delay;
        else response.due = cycle + (axi_fixed ? 4 : latency() / 4);
        bresp_pending.push_back(response);
        axi_writes++;
      end

      // Write response
      if (bvalid_o && bready_i) begin
        log_event(LogWriteDone, 0, '0, OP_LOAD, b_line, '0, '0, 1'b0, '0, RSP_OKAY);
        axi_bresp_cycle_of_line[b_line] = cycle;
        burst_done(b_line, b_start);
      end
      if (!bvalid_o || bready_i) begin
        int pick;
        pick = pick_bresp();
        if ((pick >= 0) && !axi_hold_bresp && (axi_fixed || !chance(axi_gap_pct))) begin
          bid_o <= bresp_pending[pick].id;
          bresp_o <= bresp_pending[pick].resp;
          bvalid_o <= 1'b1;
          b_line <= bresp_pending[pick].line;
          b_start <= bresp_pending[pick].start;
          bresp_pending.delete(pick);
        end else begin
          bvalid_o <= 1'b0;
        end
      end

      // Read data, one beat a cycle
      if (rvalid_o && rready_i) begin
        read_pending[read_current].beat++;
        if (read_pending[read_current].beat > read_pending[read_current].len) begin
          burst_done(read_pending[read_current].addr >> OffsetW, read_pending[read_current].start);
          axi_read_error_once.delete(read_pending[read_current].addr >> OffsetW);
          read_pending.delete(read_current);
          read_current = -1;
        end
      end
      if (!rvalid_o || rready_i) begin
        if ((read_current < 0) || axi_interleave) begin
          read_current = axi_hold_reads ? -1 : pick_read();
        end
        if ((read_current >= 0) && (axi_fixed || !chance(axi_gap_pct))) begin
          logic [AxiDataW-1:0] data;
          logic [AxiUserW-1:0] user;
          logic [1:0] resp;
          read_beat(read_pending[read_current], data, user, resp);
          if (resp != AxiOkay) axi_read_errors++;
          rid_o <= read_pending[read_current].id;
          rdata_o <= data;
          ruser_o <= user;
          rresp_o <= resp;
          rlast_o <= read_pending[read_current].beat == read_pending[read_current].len;
          rvalid_o <= 1'b1;
        end else begin
          rvalid_o <= 1'b0;
          if (axi_interleave) read_current = -1;
        end
      end

      // Publish the reads and write responses still owed
      axi_reads_waiting = read_pending.size();
      axi_bresp_waiting = bresp_pending.size();

      // Random backpressure on the inputs
      arready_o <= axi_fixed || chance(axi_ready_pct);
      awready_o <= !axi_hold_writes && (axi_fixed || chance(axi_ready_pct));
      wready_o  <= !axi_hold_writes && (axi_fixed || chance(axi_ready_pct));
    end
  end

  // Compare memory with the words a line must hold, skipping unknown bytes
  function automatic int unsigned check_line(longint unsigned line, logic [63:0] expected[],
                                             logic [7:0] unknown[], string when);
    int unsigned mismatches;
    mismatches = 0;
    for (int word = 0; word < WordsPerLine; word++) begin
      logic [63:0] mask;
      logic [63:0] held;
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        mask[byte_index*8+:8] = unknown[word][byte_index] ? 8'h00 : 8'hff;
      end
      held = memory_word(line * WordsPerLine + word);
      if (((held ^ expected[word]) & mask) != 0) begin
        mismatches++;
        fail($sformatf("%s: memory line 0x%0x word %0d holds 0x%016x, expected 0x%016x", when, line,
                       word, held, expected[word]));
      end
    end
    return mismatches;
  endfunction

  // Check that the master drives no request while in reset
  always @(posedge clk_i) begin
    if (!rst_ni && (cycle > 1) && (arvalid_i || awvalid_i || wvalid_i)) begin
      fail("AXI master drives a valid while in reset");
    end
  end

endmodule
