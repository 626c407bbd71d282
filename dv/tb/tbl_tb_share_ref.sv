// Weighted share reference

package tbl_tb_share_ref;

  // Link and stream sizes
  localparam int FLIT_PAYLOAD_SLOTS = 15;
  localparam int BEATS_PER_FLIT = 2;
  localparam int STREAM_BEAT_SLOTS = 8;
  localparam int GRANTS_PER_CYCLE = 2;

  // Targets of the requirements
  localparam real SHARE_ALLOWANCE_PERCENT = 3.0;
  localparam real LINK_USE_TARGET = 90.0;
  localparam int SHARE_WINDOW_CYCLES = 100000;

  function automatic int effective_weight(int weight);
    return (weight == 0) ? 1 : weight;
  endfunction

  // Payload slots the link carries per cycle, one beat a cycle
  function automatic real link_slot_rate();
    return real'(FLIT_PAYLOAD_SLOTS) / real'(BEATS_PER_FLIT);
  endfunction

  // Slots per cycle of one stream sending messages of one length, one beat a cycle
  function automatic real stream_slot_rate(int nslots);
    int beats;
    beats = (nslots + STREAM_BEAT_SLOTS - 1) / STREAM_BEAT_SLOTS;
    return real'(nslots) / real'(beats);
  endfunction

  // Weighted max-min fair division of a capacity among sources with upper limits
  // Each pass fixes every source whose limit lies under its weighted part of what
  // is left, because the parts of the others can only grow in later passes.
  function automatic void fair_shares(input real capacity, input int weight[], input real limit[],
                                      output real share[]);
    bit fixed[];
    real left, weight_sum;
    bit changed;
    share = new[weight.size()];
    fixed = new[weight.size()];
    foreach (share[s]) begin
      share[s] = 0.0;
      fixed[s] = 1'b0;
    end
    left = capacity;

    for (int pass = 0; pass <= weight.size(); pass++) begin
      weight_sum = 0.0;
      foreach (weight[s]) if (!fixed[s]) weight_sum += real'(effective_weight(weight[s]));
      if (weight_sum == 0.0 || left <= 0.0) break;

      // Fix the sources that cannot take their part
      changed = 1'b0;
      foreach (weight[s])
      if (!fixed[s] && limit[s] <= left * real'(effective_weight(weight[s])) / weight_sum) begin
        share[s] = limit[s];
        fixed[s] = 1'b1;
        changed  = 1'b1;
      end
      if (changed) begin
        left = capacity;
        foreach (share[s]) if (fixed[s]) left -= share[s];
        continue;
      end

      // Split the rest by weight
      foreach (weight[s])
      if (!fixed[s]) begin
        share[s] = left * real'(effective_weight(weight[s])) / weight_sum;
        fixed[s] = 1'b1;
      end
      break;
    end
  endfunction

  // Messages per cycle that a set of slot rates needs
  function automatic real message_rate(input real share[], input int nslots[]);
    real rate = 0.0;
    foreach (share[s]) rate += share[s] / real'(nslots[s]);
    return rate;
  endfunction

  function automatic real share_percent(real part, real whole);
    return (whole <= 0.0) ? 0.0 : 100.0 * part / whole;
  endfunction

  function automatic bit share_within(real measured_percent, real expected_percent);
    real difference;
    // Allow 3% of the expected share, relative to it, as the plan reads the target
    difference = measured_percent - expected_percent;
    return difference <= expected_percent * SHARE_ALLOWANCE_PERCENT / 100.0 &&
        difference >= -expected_percent * SHARE_ALLOWANCE_PERCENT / 100.0;
  endfunction

endpackage
