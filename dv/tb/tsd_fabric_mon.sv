// Bus fabric commit and beat monitor

module tsd_fabric_mon
  import tsd_pkg::*;
  import tsd_dv_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input bus_commit_t bus_commit_i,
    input bus_beat_t   bus_beat_i
);

  // Queue commits and response beats for the checker
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (bus_commit_i.valid) begin
        commit_rec_t record;
        record.cycle  = cycle;
        record.commit = bus_commit_i;
        commit_queue.push_back(record);
        if (!bus_commit_i.killed && (int'(bus_commit_i.src) < num_cores) &&
            (bus_commit_i.cmd inside {CMD_READ_SHARED, CMD_READ_UNIQUE})) begin
          l1_reads_committed++;
        end
        if (!bus_commit_i.killed && bus_commit_i.victim_valid) notices_committed++;
        if (watching_moves && !bus_commit_i.killed && (int'(bus_commit_i.src) < num_cores) &&
            ((bus_commit_i.owner && (bus_commit_i.cmd inside {CMD_READ_SHARED, CMD_READ_UNIQUE})) ||
             (bus_commit_i.cmd == CMD_UPGRADE))) begin
          moved_lines[longint'(bus_commit_i.line)] = 1'b1;
        end
      end
      if (bus_beat_i.valid) begin
        beat_rec_t record;
        record.cycle = cycle;
        record.beat  = bus_beat_i;
        beat_queue.push_back(record);
        beats_seen++;
      end
    end
  end

endmodule
