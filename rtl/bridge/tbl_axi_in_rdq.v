// Inbound bridge read queues

module tbl_axi_in_rdq (
    input wire clk,
    input wire rst_n,
    input wire lc_flush,
    input wire eq_valid,
    input wire [1:0] eq_port,
    input wire [1:0] eq_class,
    input wire [7:0] eq_weight,
    input wire [7:0] eq_die,
    input wire [39:0] eq_blk,
    input wire [3:0] eq_start,
    input wire [4:0] eq_end,
    input wire [4:0] eq_nmsg,
    input wire [303:0] eq_msgs,
    output wire eq_room,
    output wire [35:0] eq_free,
    input wire [3:0] is_class_ok,
    output wire is_want,
    output wire [1:0] is_port,
    output wire [1:0] is_class,
    output wire is_two,
    output wire [7:0] is_die,
    output wire [39:0] is_blk,
    output wire [3:0] is_start,
    output wire [4:0] is_nmsg,
    output wire [303:0] is_msgs,
    input wire is_take
);

  /* verilator lint_off UNUSEDPARAM */
  `include "tbl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NLIST = 16;
  localparam integer NPORT = 4;
  localparam integer DEPTH = TBL_IN_RDQ_PORT;
  localparam integer ENTRY_W = 366;
  localparam integer ROOM = 8;

  // Hold the head burst of every (port, class) list and the burst behind it, so that one
  // list can issue in back-to-back cycles while its RAM refills the second place
  reg [ENTRY_W-1:0] hd_q[0:NLIST-1];
  reg [NLIST-1:0] hd_valid_q;
  reg [ENTRY_W-1:0] hd_next_q[0:NLIST-1];
  reg [NLIST-1:0] hd_next_valid_q;

  // Keep the rest of each list in its port's RAM
  reg [7:0] ls_head_q[0:NLIST-1];
  reg [7:0] ls_after_q[0:NLIST-1];
  reg [7:0] ls_tail_q[0:NLIST-1];
  reg [8:0] ls_cnt_q[0:NLIST-1];
  reg [7:0] ls_weight_q[0:NLIST-1];

  // Keep each head's beat count and response slots apart, for the issue checks
  reg [NLIST-1:0] ls_two_q;
  reg [4:0] ls_cost_q[0:NLIST-1];
  reg [NLIST-1:0] ls_next_two_q;
  reg [4:0] ls_next_cost_q[0:NLIST-1];

  // Track the read landing in each port's RAM output
  reg [NPORT-1:0] ld_valid_q;
  reg [1:0] ld_class_q[0:NPORT-1];
  reg [7:0] ld_idx_q[0:NPORT-1];

  wire wn_valid;
  wire [3:0] wn_list;
  wire [NLIST-1:0] wn_hot;

  // Refill the free lists a cycle after a flush, so the flush does not fan out to them. No
  // burst arrives and no entry lands in that cycle.
  reg fr_flush_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fr_flush_q <= 1'b0;
    else fr_flush_q <= lc_flush;
  end

  wire [ENTRY_W-1:0] eq_entry = {eq_die, eq_blk, eq_start, eq_end, eq_nmsg, eq_msgs};
  wire [3:0] eq_list = {eq_port, eq_class};

  // See which lists are landing, empty or backlogged
  reg [NLIST-1:0] ls_landing;
  reg [NLIST-1:0] ls_in_ram;
  integer l;
  always @* begin
    for (l = 0; l < NLIST; l = l + 1) begin
      ls_landing[l] = ld_valid_q[l/4] && (ld_class_q[l/4] == l[1:0]);
      ls_in_ram[l]  = (ls_cnt_q[l] != 9'd0);
    end
  end

  wire [NLIST-1:0] ls_avail = hd_valid_q | hd_next_valid_q | ls_landing;
  wire [NLIST-1:0] ls_backlog = ls_avail | ls_in_ram;

  // Leave room for a read that lands next cycle, counting the burst landing now
  wire [NLIST-1:0] ls_room = ~((hd_valid_q & hd_next_valid_q) |
                               (ls_landing & (hd_valid_q | hd_next_valid_q)));

  // Offer a list again while it is taken only when a second burst stands behind the head
  wire [NLIST-1:0] ls_offer = (wn_hot & (hd_next_valid_q | ls_landing)) |
                              (~wn_hot & (hd_valid_q | ls_landing));

  // Place a burst in an empty list straight into its head
  wire eq_bypass = eq_valid && !ls_backlog[eq_list];

  // ---------------------------------------------------------------------------
  // Port banks
  // ---------------------------------------------------------------------------

  wire [NPORT-1:0] bk_write;
  wire [NPORT-1:0] bk_read;
  wire [NPORT-1:0] bk_count;
  wire [2*NPORT-1:0] bk_class;
  wire [8*NPORT-1:0] bk_addr;
  wire [8*NPORT-1:0] bk_free_head;
  wire [8*NPORT-1:0] bk_next;
  wire [8*NPORT-1:0] nx_rdata;
  wire [NPORT-1:0] bk_room;
  wire [ENTRY_W*NPORT-1:0] bk_rdata;
  wire [4*NPORT-1:0] rd_start;
  wire [5*NPORT-1:0] rd_end;

  // Take the entry after a RAM head from the lookup that lands with the refill
  reg [7:0] ls_after[0:NLIST-1];
  integer a;
  always @* begin
    for (a = 0; a < NLIST; a = a + 1) begin
      ls_after[a] = ls_landing[a] ? nx_rdata[8*(a/4)+:8] : ls_after_q[a];
    end
  end

  genvar g;
  generate
    for (g = 0; g < NPORT; g = g + 1) begin : g_port
      reg [7:0] fr_mem_q [0:DEPTH-1];
      reg [7:0] fr_rd_q;
      reg [7:0] fr_wr_q;
      reg [8:0] fr_cnt_q;

      localparam integer LIST_BASE = g * 4;

      // Refill the wanted list as it is taken, else the first list with room
      wire sp_here = wn_valid && (wn_list[3:2] == g[1:0]) && ls_in_ram[wn_list];
      reg nd_any;
      reg [1:0] nd_class;
      integer c;
      always @* begin
        nd_any   = 1'b0;
        nd_class = 2'd0;
        for (c = 3; c >= 0; c = c - 1) begin
          if (ls_room[LIST_BASE+c] && ls_in_ram[LIST_BASE+c]) begin
            nd_any   = 1'b1;
            nd_class = c[1:0];
          end
        end
      end

      // Write first, since an enqueue cannot wait
      assign bk_write[g] = eq_valid && !eq_bypass && (eq_port == g[1:0]);
      assign bk_read[g] = !bk_write[g] && (sp_here || nd_any);
      assign bk_class[2*g+:2] = sp_here ? wn_list[1:0] : nd_class;
      assign bk_count[g] = bk_read[g] && (!sp_here || ls_room[wn_list] || is_take);
      assign bk_free_head[8*g+:8] = fr_mem_q[fr_rd_q];
      assign bk_addr[8*g+:8] = bk_write[g] ? fr_mem_q[fr_rd_q] :
          ls_head_q[{g[1:0], bk_class[2*g+:2]}];
      assign bk_next[8*g+:8] = ls_after[{g[1:0], bk_class[2*g+:2]}];
      assign bk_room[g] = (fr_cnt_q >= ROOM[8:0]);
      assign eq_free[9*g+:9] = fr_cnt_q;

      tbl_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(ENTRY_W),
          .AW   (8)
      ) u_ram (
          .clk  (clk),
          .ce   (bk_write[g] || bk_read[g]),
          .we   (bk_write[g]),
          .addr (bk_addr[8*g+:8]),
          .wdata(eq_entry),
          .rdata(bk_rdata[ENTRY_W*g+:ENTRY_W])
      );

      assign rd_start[4*g+:4] = bk_rdata[ENTRY_W*g+314+:4];
      assign rd_end[5*g+:5]   = bk_rdata[ENTRY_W*g+309+:5];

      // Free an entry once its burst has landed in the head
      integer i;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (i = 0; i < DEPTH; i = i + 1) fr_mem_q[i] <= i[7:0];
          fr_rd_q  <= 8'd0;
          fr_wr_q  <= 8'd0;
          fr_cnt_q <= DEPTH[8:0];
        end else if (fr_flush_q) begin
          for (i = 0; i < DEPTH; i = i + 1) fr_mem_q[i] <= i[7:0];
          fr_rd_q  <= 8'd0;
          fr_wr_q  <= 8'd0;
          fr_cnt_q <= DEPTH[8:0];
        end else begin
          if (ld_valid_q[g]) fr_mem_q[fr_wr_q] <= ld_idx_q[g];
          if (ld_valid_q[g]) fr_wr_q <= fr_wr_q + 8'd1;
          if (bk_write[g]) fr_rd_q <= fr_rd_q + 8'd1;
          fr_cnt_q <= fr_cnt_q + {8'd0, ld_valid_q[g]} - {8'd0, bk_write[g]};
        end
      end

      // Link the new entry behind its list's tail, and look up the entry after the new RAM
      // head of a refilled list. An append and a refill never meet in one port.
      tbl_ram_2p #(
          .DEPTH(DEPTH),
          .WIDTH(8),
          .AW   (8)
      ) u_next (
          .clk    (clk),
          .wr_en  (bk_write[g] && ls_in_ram[eq_list]),
          .wr_addr(ls_tail_q[eq_list]),
          .wr_data(fr_mem_q[fr_rd_q]),
          .rd_en  (bk_read[g]),
          .rd_addr(bk_next[8*g+:8]),
          .rd_data(nx_rdata[8*g+:8])
      );
    end
  endgenerate

  assign eq_room = &bk_room;

  // ---------------------------------------------------------------------------
  // List state
  // ---------------------------------------------------------------------------

  wire wn_taken = wn_valid && is_take;

  // Move the burst behind a taken head forward, and place an arriving burst in the
  // first free place
  reg [NLIST-1:0] hd_taken;
  reg [NLIST-1:0] hd_fill;
  reg [NLIST-1:0] hd_shift_valid;
  reg [NLIST-1:0] hd_keep_next;
  reg [ENTRY_W-1:0] hd_in_entry[0:NLIST-1];
  reg [NLIST-1:0] hd_in_two;
  reg [4:0] hd_in_cost[0:NLIST-1];
  integer m;
  always @* begin
    for (m = 0; m < NLIST; m = m + 1) begin
      hd_taken[m] = wn_taken && wn_hot[m];
      hd_fill[m] = (eq_bypass && (eq_list == m[3:0])) || ls_landing[m];
      hd_shift_valid[m] = hd_taken[m] ? hd_next_valid_q[m] : hd_valid_q[m];
      hd_keep_next[m] = !hd_taken[m] && hd_next_valid_q[m];
      if (eq_bypass && (eq_list == m[3:0])) begin
        hd_in_entry[m] = eq_entry;
        hd_in_two[m]   = !eq_start[3] && (eq_end > 5'd8);
        hd_in_cost[m]  = eq_end - {1'b0, eq_start};
      end else begin
        hd_in_entry[m] = bk_rdata[ENTRY_W*(m/4)+:ENTRY_W];
        hd_in_two[m]   = !rd_start[4*(m/4)+3] && (rd_end[5*(m/4)+:5] > 5'd8);
        hd_in_cost[m]  = rd_end[5*(m/4)+:5] - {1'b0, rd_start[4*(m/4)+:4]};
      end
    end
  end

  integer p;
  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_valid_q <= {NLIST{1'b0}};
      hd_next_valid_q <= {NLIST{1'b0}};
      ld_valid_q <= {NPORT{1'b0}};
      for (k = 0; k < NLIST; k = k + 1) ls_cnt_q[k] <= 9'd0;
    end else if (lc_flush) begin
      hd_valid_q <= {NLIST{1'b0}};
      hd_next_valid_q <= {NLIST{1'b0}};
      ld_valid_q <= {NPORT{1'b0}};
      for (k = 0; k < NLIST; k = k + 1) ls_cnt_q[k] <= 9'd0;
    end else begin
      ld_valid_q <= bk_count;
      for (k = 0; k < NLIST; k = k + 1) begin
        hd_valid_q[k] <= hd_fill[k] || hd_shift_valid[k];
        hd_next_valid_q[k] <= (hd_fill[k] && hd_shift_valid[k]) || hd_keep_next[k];
        if (bk_write[k/4] && (eq_list == k[3:0])) ls_cnt_q[k] <= ls_cnt_q[k] + 9'd1;
        else if (bk_count[k/4] && (bk_class[2*(k/4)+:2] == k[1:0]))
          ls_cnt_q[k] <= ls_cnt_q[k] - 9'd1;
      end
    end
  end

  // Keep list pointers and heads without reset, since counts and valid bits guard them
  always @(posedge clk) begin
    for (p = 0; p < NPORT; p = p + 1) begin
      ld_class_q[p] <= bk_class[2*p+:2];
      ld_idx_q[p]   <= bk_addr[8*p+:8];
    end
    for (k = 0; k < NLIST; k = k + 1) begin
      if (hd_fill[k] && !hd_shift_valid[k]) begin
        hd_q[k] <= hd_in_entry[k];
        ls_two_q[k] <= hd_in_two[k];
        ls_cost_q[k] <= hd_in_cost[k];
      end else if (hd_taken[k] && hd_next_valid_q[k]) begin
        hd_q[k] <= hd_next_q[k];
        ls_two_q[k] <= ls_next_two_q[k];
        ls_cost_q[k] <= ls_next_cost_q[k];
      end
      if (hd_fill[k] && hd_shift_valid[k]) begin
        hd_next_q[k] <= hd_in_entry[k];
        ls_next_two_q[k] <= hd_in_two[k];
        ls_next_cost_q[k] <= hd_in_cost[k];
      end
      if (eq_valid && (eq_list == k[3:0])) ls_weight_q[k] <= eq_weight;
      if (bk_write[k/4] && (eq_list == k[3:0])) begin
        ls_tail_q[k] <= bk_free_head[8*(k/4)+:8];
        if (!ls_in_ram[k]) ls_head_q[k] <= bk_free_head[8*(k/4)+:8];
      end else if (bk_count[k/4] && (bk_class[2*(k/4)+:2] == k[1:0])) begin
        ls_head_q[k] <= bk_next[8*(k/4)+:8];
      end

      // Keep the entry after the RAM head, written directly when the head is also the tail
      if (bk_write[k/4] && (eq_list == k[3:0]) && (ls_cnt_q[k] == 9'd1))
        ls_after_q[k] <= bk_free_head[8*(k/4)+:8];
      else if (ls_landing[k]) ls_after_q[k] <= nx_rdata[8*(k/4)+:8];
    end
  end

  // ---------------------------------------------------------------------------
  // Weighted pick
  // ---------------------------------------------------------------------------

  reg [8*NLIST-1:0] ls_weight;
  reg [ENTRY_W-1:0] hd_entry;
  always @* begin
    for (k = 0; k < NLIST; k = k + 1) begin
      ls_weight[8*k+:8] = ls_weight_q[k];
    end
    hd_entry = hd_q[wn_list];
  end

  // Select the wanted head's beat count and slots with the one-hot want
  reg wn_two;
  reg [4:0] wn_cost;
  always @* begin
    wn_two  = 1'b0;
    wn_cost = 5'd0;
    for (k = 0; k < NLIST; k = k + 1) begin
      wn_two  = wn_two || (wn_hot[k] && ls_two_q[k]);
      wn_cost = wn_cost | (wn_hot[k] ? ls_cost_q[k] : 5'd0);
    end
  end

  tbl_axi_in_rdarb u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .lc_flush  (lc_flush),
      .ls_offer  (ls_offer),
      .ls_backlog(ls_backlog),
      .ls_weight (ls_weight),
      .cl_ok     (is_class_ok),
      .wn_valid  (wn_valid),
      .wn_list   (wn_list),
      .wn_hot    (wn_hot),
      .wn_take   (wn_taken),
      .wn_cost   (wn_cost)
  );

  // Leave the end slot to the per-list copies
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] hd_unused_end = hd_entry[313:309];
  /* verilator lint_on UNUSEDSIGNAL */

  assign is_want  = wn_valid;
  assign is_port  = wn_list[3:2];
  assign is_class = wn_list[1:0];
  assign is_two   = wn_two;
  assign is_die   = hd_entry[365:358];
  assign is_blk   = hd_entry[357:318];
  assign is_start = hd_entry[317:314];
  assign is_nmsg  = hd_entry[308:304];
  assign is_msgs  = hd_entry[303:0];

endmodule
