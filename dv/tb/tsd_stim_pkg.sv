// Stimulus streams

package tsd_stim_pkg;

  // Stream bases, one stream per agent or per thread of a bench
  localparam int unsigned StreamTest = 32'h0000_0001;
  localparam int unsigned StreamBench = 32'h0000_0002;
  localparam int unsigned StreamAxi = 32'h0000_0003;
  localparam int unsigned StreamBus = 32'h0000_0006;
  localparam int unsigned StreamThread = 32'h0000_0100;
  localparam int unsigned StreamAgent = 32'h0000_0200;
  localparam int unsigned StreamLane = 32'h0000_0300;

  longint unsigned stream_state[int unsigned];
  longint unsigned seed_value;
  bit seed_known;

  // Read the test's seed once
  function automatic longint unsigned test_seed();
    longint unsigned value;
    if (!seed_known) begin
      if ($value$plusargs("seed=%d", value)) begin
        seed_value = value;
      end else begin
        seed_value = 1;
        $display("stim: no +seed, stimulus drawn on seed 1");
      end
      seed_known = 1'b1;
    end
    return seed_value;
  endfunction

  // Mix 64 bits (the finalizer of splitmix64)
  function automatic longint unsigned stim_mix(longint unsigned value);
    value = (value ^ (value >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    value = (value ^ (value >> 27)) * 64'h94d0_49bb_1331_11eb;
    return value ^ (value >> 31);
  endfunction

  // Draw 64 bits from a stream, which starts from the test's seed and its own number
  function automatic longint unsigned stim_next(int unsigned stream);
    longint unsigned state;
    if (stream_state.exists(stream)) state = stream_state[stream];
    else state = stim_mix(test_seed() ^ stim_mix(64'(stream) + 64'h6a09_e667_f3bc_c909));
    state += 64'h9e37_79b9_7f4a_7c15;
    stream_state[stream] = state;
    return stim_mix(state);
  endfunction

  // Draw 32 bits, in place of $urandom
  function automatic int unsigned stim_word(int unsigned stream);
    return 32'(stim_next(stream) >> 32);
  endfunction

  // Draw 64 bits of store data
  function automatic logic [63:0] stim_dword(int unsigned stream);
    return stim_next(stream);
  endfunction

  // Draw uniformly between two limits, either one the larger, in place of $urandom_range
  function automatic int unsigned stim_range(int unsigned stream, int unsigned limit,
                                             int unsigned other = 0);
    longint unsigned low;
    longint unsigned high;
    longint unsigned span;
    low  = 64'((limit < other) ? limit : other);
    high = 64'((limit < other) ? other : limit);
    span = high - low + 1;
    return 32'(low + (((stim_next(stream) >> 32) * span) >> 32));
  endfunction

endpackage
