// Self-test of the testbench models

module tb_models;

  import tbl_tb_ref::*;
  import tbl_tb_share_ref::*;

  localparam int LATENCY = 257;
  localparam int BEATS = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   checks = 0;

  always #5 clk = ~clk;
  always @(negedge clk) cycle++;

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // Channel under test
  logic          tx_valid = 1'b0;
  logic          tx_sof = 1'b0;
  logic [1023:0] tx_data = '0;
  wire           tx_ready;
  wire           rx_valid;
  wire           rx_sof;
  wire  [1023:0] rx_data;

  tbl_tb_channel #(
      .DIR(0)
  ) u_channel (
      .clk(clk),
      .tx_rst_n(1'b1),
      .tx_valid(tx_valid),
      .tx_ready(tx_ready),
      .tx_sof(tx_sof),
      .tx_data(tx_data),
      .rx_valid(rx_valid),
      .rx_sof(rx_sof),
      .rx_data(rx_data)
  );

  // HBM model under test, serving requests from instance 1
  logic          awvalid = 1'b0;
  wire           awready;
  logic [   3:0] awid = '0;
  logic [  47:0] awaddr = '0;
  logic [   7:0] awlen = '0;
  logic [   2:0] awsize = '0;
  logic [   1:0] awburst = '0;
  logic          wvalid = 1'b0;
  wire           wready;
  logic [1023:0] wdata = '0;
  logic [ 127:0] wstrb = '0;
  logic          wlast = 1'b0;
  wire           bvalid;
  logic          bready = 1'b1;
  wire  [   3:0] bid;
  wire  [   1:0] bresp;
  logic          arvalid = 1'b0;
  wire           arready;
  logic [   3:0] arid = '0;
  logic [  47:0] araddr = '0;
  logic [   7:0] arlen = '0;
  logic [   2:0] arsize = '0;
  logic [   1:0] arburst = '0;
  wire           rvalid;
  logic          rready = 1'b1;
  wire  [   3:0] rid;
  wire  [1023:0] rdata;
  wire  [   1:0] rresp;
  wire           rlast;

  tbl_tb_hbm #(
      .INST(0)
  ) u_hbm (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .wvalid(wvalid),
      .wready(wready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .bvalid(bvalid),
      .bready(bready),
      .bid(bid),
      .bresp(bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .rvalid(rvalid),
      .rready(rready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast)
  );

  // Compare the CRC function with the zlib vectors
  task automatic crc_vectors(string path);
    int fd, lines;
    bit [2047:0] flit;
    bit [  31:0] crc;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    lines = 0;
    while ($fscanf(
        fd, "%h %h", flit, crc
    ) == 2) begin
      check(flit_crc(flit) == crc, $sformatf(
            "CRC vector %0d: model gives %h, zlib %h", lines, flit_crc(flit), crc));
      lines++;
    end
    $fclose(fd);
    check(lines == 64, $sformatf("%0d CRC vectors read, expected 64", lines));
    $display("CRC vectors: %0d compared", lines);
  endtask

  // Send beats through the channel and compare what comes out
  bit     [1025:0] sent      [$];
  longint          sent_cycle[$];
  int received = 0, flipped_bits = 0, beats_out = 0;

  always @(posedge clk) begin
    if (tx_valid) begin
      sent.push_back({tx_valid, tx_sof, tx_data});
      sent_cycle.push_back(cycle);
    end
    if (rx_valid) begin
      beats_out++;
      while (sent.size() > 0 && sent_cycle[0] + LATENCY < cycle) begin
        void'(sent.pop_front());
        void'(sent_cycle.pop_front());
      end
      if (sent.size() == 0 || sent_cycle[0] + LATENCY != cycle) begin
        fail($sformatf(
             "channel beat at cycle %0d matches no beat sent %0d cycles earlier", cycle, LATENCY));
      end else begin
        checks++;
        if (sent[0][1024] != rx_sof) fail("channel changed the start-of-flit bit");
        flipped_bits += $countones(sent[0][1023:0] ^ rx_data);
        void'(sent.pop_front());
        void'(sent_cycle.pop_front());
      end
    end
  end

  task automatic channel_run(int corrupt_one_in, int drop_one_in, int flits_to_send,
                             bit drop_all = 1'b0);
    ccfg[0] = default_chan_cfg();
    ccfg[0].latency = LATENCY;
    ccfg[0].corrupt_one_in = corrupt_one_in;
    ccfg[0].drop_one_in = drop_one_in;
    ccfg[0].drop_all = drop_all;
    ccfg[0].check_format = 1'b0;
    flipped_bits = 0;
    beats_out = 0;
    for (int f = 0; f < flits_to_send; f++) begin
      for (int b = 0; b < 2; b++) begin
        @(posedge clk);
        tx_valid <= 1'b1;
        tx_sof   <= (b == 0);
        for (int w = 0; w < 32; w++) tx_data[32*w+:32] <= $urandom;
      end
      if (f % 3 == 0) begin
        @(posedge clk);
        tx_valid <= 1'b0;
      end
    end
    @(posedge clk);
    tx_valid <= 1'b0;
    repeat (LATENCY + 4) @(posedge clk);
  endtask

  task automatic channel_tests();
    int corrupted_before, dropped_before;
    channel_run(0, 0, BEATS / 2);
    check(flipped_bits == 0 && beats_out == BEATS, $sformatf(
          "clean channel: %0d beats out of %0d, %0d bits changed", beats_out, BEATS, flipped_bits));
    corrupted_before = cstat[0].corrupted;
    channel_run(10, 0, BEATS / 2);
    check(flipped_bits == cstat[0].corrupted - corrupted_before && flipped_bits > 0, $sformatf(
          "corrupting channel: %0d bits changed for %0d corrupted flits",
          flipped_bits,
          cstat[0].corrupted - corrupted_before
          ));
    dropped_before = cstat[0].dropped;
    channel_run(0, 50, BEATS / 2);
    check(
        beats_out == BEATS - 2 * (cstat[0].dropped - dropped_before) &&
              cstat[0].dropped - dropped_before >= 8,
        $sformatf(
        "dropping channel: %0d beats out of %0d with %0d flits dropped",
        beats_out,
        BEATS,
        cstat[0].dropped - dropped_before
        ));
    dropped_before = cstat[0].dropped;
    channel_run(0, 0, BEATS / 2, 1'b1);
    check(beats_out == 0 && cstat[0].dropped - dropped_before == BEATS / 2, $sformatf(
          "channel dropping every flit: %0d beats out, %0d of %0d flits dropped",
          beats_out,
          cstat[0].dropped - dropped_before,
          BEATS / 2
          ));
    channel_run(0, 0, BEATS / 2);
    check(beats_out == BEATS, $sformatf(
          "channel after dropping every flit: %0d beats out of %0d", beats_out, BEATS));
    $display("channel: latency %0d, %0d flits corrupted, %0d dropped", LATENCY, cstat[0].corrupted,
             cstat[0].dropped);
  endtask

  // Write bursts into the HBM model, then read them back on two IDs
  bit [1023:0] written   [16];
  int          order_seen[ $];

  always @(posedge clk) begin
    if (rvalid && rready && rlast) begin
      automatic int found = -1;
      for (int n = 0; n < 16; n++) if (written[n] == rdata) found = n;
      order_seen.push_back(found);
    end
  end

  task automatic hbm_tests();
    bit [47:0] base;
    int bad;
    base = region_base(NUM_PORT + 2);
    hcfg[0] = default_hbm_cfg();
    for (int n = 0; n < 16; n++) begin
      @(posedge clk);
      awvalid <= 1'b1;
      awid    <= {2'd2, 2'(n % 2)};
      awaddr  <= base + 48'(256 * n);
      awlen   <= 8'd1;
      awsize  <= 3'd7;
      awburst <= BURST_INCR;
      do @(posedge clk); while (!awready);
      awvalid <= 1'b0;
    end

    // Write data, one burst after the other
    for (int n = 0; n < 16; n++) begin
      for (int b = 0; b < 2; b++) begin
        bit [1023:0] data;
        for (int w = 0; w < 32; w++) data[32*w+:32] = $urandom;
        if (b == 0) written[n] = data;
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= (b == 0) ? '1 : '0;
        wlast  <= (b == 1);
        do @(posedge clk); while (!wready);
      end
    end
    wvalid <= 1'b0;
    repeat (300) @(posedge clk);
    check(u_hbm.pending() == 0, $sformatf("HBM: %0d writes not answered", u_hbm.pending()));

    // Read back, alternating between two IDs
    order_seen.delete();
    for (int n = 0; n < 16; n++) begin
      arvalid <= 1'b1;
      arid    <= {2'd2, 2'(n % 2)};
      araddr  <= base + 48'(256 * n);
      arlen   <= 8'd0;
      arsize  <= 3'd7;
      arburst <= BURST_INCR;
      do @(posedge clk); while (!arready);
    end
    arvalid <= 1'b0;
    repeat (300) @(posedge clk);
    check(order_seen.size() == 16, $sformatf("HBM: %0d of 16 reads answered", order_seen.size()));
    bad = 0;
    for (int n = 0; n < 16; n++) begin
      bit [47:0] a;
      a = base + 48'(256 * n);
      if (u_hbm.read_line(
              a
          ) != written[n][511:0] || u_hbm.read_line(
              a + 64
          ) != written[n][1023:512])
        bad++;
      if (u_hbm.read_line(a + 128) != pattern_line(0, (a + 128) >> 6)) bad++;
    end
    check(bad == 0, $sformatf("HBM: %0d lines differ from what was written", bad));

    // Check order within each ID and note any reordering across IDs
    bad = 0;
    for (int i = 0; i < order_seen.size(); i++) begin
      if (order_seen[i] < 0) bad++;
      for (int j = 0; j < i; j++)
      if (order_seen[j] % 2 == order_seen[i] % 2 && order_seen[j] > order_seen[i]) bad++;
    end
    check(bad == 0, $sformatf("HBM: read data out of order within an ID: %p", order_seen));
    $display("HBM: bursts returned in the order %p", order_seen);
  endtask

  // Fair shares against cases worked by hand
  int share_cases = 0;

  function automatic void share_case(string name, real capacity, int weight[], real limit[],
                                     real expected[]);
    real share[];
    bit ok = 1'b1;
    share_cases++;
    fair_shares(capacity, weight, limit, share);
    foreach (expected[s])
    if (share[s] > expected[s] + 1.0e-9 || share[s] < expected[s] - 1.0e-9) ok = 1'b0;
    check(ok, $sformatf("fair shares, %s: %p, expected %p", name, share, expected));
  endfunction

  task automatic share_tests();
    share_case("weights 1:1:2:4, no limit", 7.5, '{1, 1, 2, 4}, '{8.0, 8.0, 8.0, 8.0},
               '{0.9375, 0.9375, 1.875, 3.75});
    share_case("weight 0 taken as 1", 7.5, '{0, 1}, '{8.0, 8.0}, '{3.75, 3.75});
    share_case("heavy source limited", 7.5, '{200, 100, 100}, '{1.0, 8.0, 8.0}, '{1.0, 3.25, 3.25});
    share_case("two limited in one pass", 7.5, '{4, 2, 1, 1}, '{1.0, 1.5, 8.0, 8.0},
               '{1.0, 1.5, 2.5, 2.5});
    share_case("second source limited only in the second pass", 7.5, '{1, 1, 1}, '{1.0, 3.0, 8.0},
               '{1.0, 3.0, 3.5});
    share_case("offered load under capacity", 7.5, '{5, 1}, '{1.0, 2.0}, '{1.0, 2.0});
    share_case("limit equal to the weighted part", 6.0, '{1, 1, 1}, '{2.0, 8.0, 8.0},
               '{2.0, 2.0, 2.0});
    check(link_slot_rate() == 7.5, $sformatf("link slot rate %f", link_slot_rate()));
    check(stream_slot_rate(1) == 1.0 && stream_slot_rate(8) == 8.0 && stream_slot_rate(9
          ) == 4.5 && stream_slot_rate(16) == 8.0 && stream_slot_rate(17) == 17.0 / 3.0,
          "stream slot rates of 1, 8, 9, 16 and 17 slots");
    check(share_within(12.87, 12.5) && !share_within(12.88, 12.5) && share_within(12.13, 12.5) &&
          !share_within(12.12, 12.5), "share allowance of 3% of the share");
    $display("fair shares: %0d cases checked", share_cases);
  endtask

  initial begin
    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    crc_vectors("dv/tests/cases/crc_vectors.txt");
    share_tests();
    channel_tests();
    hbm_tests();
    $display("tb_models: %0d checks, %0d errors", checks, errors);
    if (errors > 0) $fatal(1, "tb_models failed");
    $finish;
  end

endmodule
