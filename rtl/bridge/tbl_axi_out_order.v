// Outbound bridge per-ID response order

module tbl_axi_out_order #(
    parameter integer TAG_W   = 8,
    parameter integer NUM_TAG = 256
) (
    input wire clk,
    input wire rst_n,
    input wire alloc_valid,
    input wire [TAG_W-1:0] alloc_tag,
    input wire [5:0] alloc_id,
    input wire alloc_done,
    input wire [NUM_TAG-1:0] tag_done,
    input wire [NUM_TAG-1:0] tag_hit,
    input wire [7:0] cpl_valid,
    input wire [8*TAG_W-1:0] cpl_tag,
    input wire retire_valid,
    input wire [TAG_W-1:0] retire_tag,
    input wire [5:0] retire_id,
    output wire retire_drain,
    output wire rdy_valid,
    output wire [TAG_W-1:0] rdy_tag,
    output wire [TAG_W-1:0] rdy_tag_next,
    input wire rdy_pop
);

  localparam integer NUM_ID = 64;
  localparam integer NUM_SRC = 11;

  // Each ID keeps its open pieces as a list in request order, from the piece being answered
  // or waiting to be answered to the newest. Only the head of a list is ever released to the
  // ready queue, so the queue holds at most one piece per ID.
  reg [TAG_W-1:0] ord_tail_q[0:NUM_ID-1];
  reg [NUM_ID-1:0] ord_open_q;
  reg [NUM_TAG-1:0] ord_wait_q;
  reg [TAG_W-1:0] ord_walk_q;

  reg [TAG_W-1:0] ord_ready_q[0:NUM_ID-1];
  reg [5:0] ord_ready_rd_q;
  reg [5:0] ord_ready_rd_inc_q;
  reg [6:0] ord_ready_count_q;

  // Retire the head of an ID and release the next piece once it is answered. The piece
  // retired is always the one taken last from the ready queue, so its next piece is looked
  // up when it is taken and kept in a register, which a later link to it overwrites.
  reg [TAG_W-1:0] ord_taken_q;
  reg [TAG_W-1:0] ord_taken_next_q;
  wire [TAG_W-1:0] ord_retire_next = ord_taken_next_q;
  wire ord_retire_only = (ord_tail_q[retire_id] == retire_tag);
  // Compare the next piece with the completion lanes directly, rather than look it up in
  // the decoded hits, which come late
  reg ord_next_hit;
  reg ord_walk_hit;
  integer k;
  always @(*) begin
    ord_next_hit = 1'b0;
    ord_walk_hit = 1'b0;
    for (k = 0; k < 8; k = k + 1) begin
      if (cpl_valid[k] && (cpl_tag[TAG_W*k+:TAG_W] == ord_retire_next)) ord_next_hit = 1'b1;
      if (cpl_valid[k] && (cpl_tag[TAG_W*k+:TAG_W] == ord_walk_q)) ord_walk_hit = 1'b1;
    end
  end
  wire ord_next_done = tag_done[ord_retire_next] || ord_next_hit;
  wire ord_retire_push = retire_valid && !ord_retire_only && ord_next_done;
  wire ord_retire_wait = retire_valid && !ord_retire_only && !ord_next_done;

  // Append a new piece, or start the list and release it if it needs no answer
  wire ord_alloc_same = retire_valid && (retire_id == alloc_id);
  wire ord_append = alloc_valid && ord_open_q[alloc_id] && !(ord_alloc_same && ord_retire_only);
  wire ord_start = alloc_valid && !ord_append;
  wire ord_start_push = ord_start && alloc_done;
  wire ord_start_wait = ord_start && !alloc_done;

  // Flag an ID whose last open piece retires with no piece of it appended
  assign retire_drain = retire_valid && ord_retire_only && !(alloc_valid && ord_alloc_same);

  // Release heads that a flush completed without an answer, one tag per cycle
  wire ord_walk_push = ord_wait_q[ord_walk_q] && tag_done[ord_walk_q] && !ord_walk_hit;

  // Gather the releases of this cycle
  reg [NUM_SRC-1:0] ord_release;
  reg [TAG_W*NUM_SRC-1:0] ord_release_tag;
  integer l;
  always @(*) begin
    for (l = 0; l < 8; l = l + 1) begin
      ord_release[l] = cpl_valid[l] && ord_wait_q[cpl_tag[TAG_W*l+:TAG_W]];
      ord_release_tag[TAG_W*l+:TAG_W] = cpl_tag[TAG_W*l+:TAG_W];
    end
    ord_release[8] = ord_retire_push;
    ord_release_tag[TAG_W*8+:TAG_W] = ord_retire_next;
    ord_release[9] = ord_start_push;
    ord_release_tag[TAG_W*9+:TAG_W] = alloc_tag;
    ord_release[10] = ord_walk_push;
    ord_release_tag[TAG_W*10+:TAG_W] = ord_walk_q;
  end

  // Link pieces; the link of the queue head is looked up below
  wire [TAG_W-1:0] ord_link_at = ord_tail_q[alloc_id];
  wire [TAG_W-1:0] ord_head_next;
  wire [TAG_W-1:0] ord_head_link;

  // Keep the next piece of the piece taken last
  wire ord_ready_pop;
  always @(posedge clk) begin
    if (ord_ready_pop) begin
      ord_taken_q <= rdy_tag;
      if (ord_append && (ord_link_at == rdy_tag)) ord_taken_next_q <= alloc_tag;
      else ord_taken_next_q <= ord_head_link;
    end else if (ord_append && (ord_link_at == ord_taken_q)) begin
      ord_taken_next_q <= alloc_tag;
    end
  end

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_open_q <= {NUM_ID{1'b0}};
      for (i = 0; i < NUM_ID; i = i + 1) ord_tail_q[i] <= {TAG_W{1'b0}};
    end else begin
      if (retire_valid && ord_retire_only) ord_open_q[retire_id] <= 1'b0;
      if (alloc_valid) begin
        ord_open_q[alloc_id] <= 1'b1;
        ord_tail_q[alloc_id] <= alloc_tag;
      end
    end
  end

  // Mark heads that wait for their answer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_wait_q <= {NUM_TAG{1'b0}};
      ord_walk_q <= {TAG_W{1'b0}};
    end else begin
      ord_walk_q <= ord_walk_q + 1'b1;

      // Clear the waiting bit of every answered tag
      ord_wait_q <= ord_wait_q & ~tag_hit;
      if (ord_walk_push) ord_wait_q[ord_walk_q] <= 1'b0;
      if (ord_retire_wait) ord_wait_q[ord_retire_next] <= 1'b1;
      if (ord_start_wait) ord_wait_q[alloc_tag] <= 1'b1;
    end
  end

  // Rank each release by the releases before it, one-hot. The releases are counted inside
  // groups of four sources, which is all that is done ahead of the register, because the
  // releases of the completion lanes and of a flush settle late. In the next cycle the local
  // ranks are moved by the one-hot sum of the groups before, and the tags are packed and
  // placed.
  localparam integer GROUP = 4;
  localparam integer NUM_GROUP = (NUM_SRC + GROUP - 1) / GROUP;
  reg [  GROUP:0] ord_local_rank [  0:NUM_SRC-1];
  reg [  GROUP:0] ord_group_total[0:NUM_GROUP-1];
  reg [GROUP-1:0] ord_local_taken[  0:NUM_SRC-1];
  always @(*) begin
    for (l = 0; l < NUM_SRC; l = l + 1) begin
      if (l % GROUP == 0) ord_local_rank[l] = {{GROUP{1'b0}}, 1'b1};
      else if (ord_release[l-1]) ord_local_rank[l] = {ord_local_rank[l-1][GROUP-1:0], 1'b0};
      else ord_local_rank[l] = ord_local_rank[l-1];
      ord_local_taken[l] = ord_local_rank[l][GROUP-1:0] & {GROUP{ord_release[l]}};
    end
    for (l = 0; l < NUM_SRC; l = l + 1) begin
      if ((l % GROUP == GROUP - 1) || (l == NUM_SRC - 1)) begin
        if (ord_release[l]) ord_group_total[l/GROUP] = {ord_local_rank[l][GROUP-1:0], 1'b0};
        else ord_group_total[l/GROUP] = ord_local_rank[l];
      end
    end
  end

  // Register the releases, their local ranks, the group totals and the tags
  reg [NUM_SRC-1:0] ord_release_s1;
  reg [GROUP-1:0] ord_local_taken_s1[0:NUM_SRC-1];
  reg [GROUP:0] ord_group_total_s1[0:NUM_GROUP-1];
  reg [TAG_W*NUM_SRC-1:0] ord_release_tag_s1;
  integer g;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_release_s1 <= {NUM_SRC{1'b0}};
      for (l = 0; l < NUM_SRC; l = l + 1) ord_local_taken_s1[l] <= {GROUP{1'b0}};
      for (g = 0; g < NUM_GROUP; g = g + 1) ord_group_total_s1[g] <= {{GROUP{1'b0}}, 1'b1};
    end else begin
      ord_release_s1 <= ord_release;
      for (l = 0; l < NUM_SRC; l = l + 1) ord_local_taken_s1[l] <= ord_local_taken[l];
      for (g = 0; g < NUM_GROUP; g = g + 1) ord_group_total_s1[g] <= ord_group_total[g];
    end
  end

  always @(posedge clk) begin
    ord_release_tag_s1 <= ord_release_tag;
  end

  // Add the group totals one-hot, move each local rank by its group's base and pack the
  // tags into consecutive places, place d holding the release of rank d
  reg [NUM_SRC:0] ord_group_base[0:NUM_GROUP];
  reg [NUM_SRC-1:0] ord_release_rank[0:NUM_SRC-1];
  reg [NUM_SRC-1:0] ord_place_full;
  reg [3:0] ord_release_total;
  reg [TAG_W-1:0] ord_place_tag[0:NUM_SRC-1];
  integer j;
  integer d;
  always @(*) begin
    ord_group_base[0] = {{NUM_SRC{1'b0}}, 1'b1};
    for (g = 0; g < NUM_GROUP; g = g + 1) begin
      ord_group_base[g+1] = {(NUM_SRC + 1) {1'b0}};
      for (d = 0; d <= NUM_SRC; d = d + 1) begin
        for (j = 0; j <= GROUP && j <= d; j = j + 1)
        ord_group_base[g+1][d] = ord_group_base[g+1][d] |
            (ord_group_base[g][d-j] & ord_group_total_s1[g][j]);
      end
    end

    for (l = 0; l < NUM_SRC; l = l + 1) begin
      for (d = 0; d < NUM_SRC; d = d + 1) begin
        ord_release_rank[l][d] = 1'b0;
        for (j = 0; j < GROUP && j <= d; j = j + 1)
        ord_release_rank[l][d] = ord_release_rank[l][d] |
            (ord_group_base[l/GROUP][d-j] & ord_local_taken_s1[l][j]);
      end
    end

    for (d = 0; d < NUM_SRC; d = d + 1) begin
      ord_place_tag[d] = {TAG_W{1'b0}};
      for (l = d; l < NUM_SRC; l = l + 1) begin
        if (ord_release_rank[l][d])
          ord_place_tag[d] = ord_place_tag[d] | ord_release_tag_s1[TAG_W*l+:TAG_W];
      end
    end

    ord_release_total = 4'd0;
    for (d = 0; d <= NUM_SRC; d = d + 1) begin
      if (ord_group_base[NUM_GROUP][d]) ord_release_total = ord_release_total | d[3:0];
    end
    for (d = 0; d < NUM_SRC; d = d + 1) ord_place_full[d] = |(ord_group_base[NUM_GROUP] >> (d + 1));
  end

  // Ready queue. Each entry takes the place at its distance from the write pointer. The
  // distance is decoded from the pointer register against constants, so only the packed tags
  // arrive late. One pointer is kept rather than a distance per entry, because registers that
  // differ only by a constant are joined by synthesis and the equivalence proof cannot pair them.
  reg [5:0] ord_ready_wr_q;
  integer e;

  always @(posedge clk) begin
    for (e = 0; e < NUM_ID; e = e + 1) begin
      for (d = 0; d < NUM_SRC; d = d + 1) begin
        if ((ord_ready_wr_q == e[5:0] - d[5:0]) && ord_place_full[d])
          ord_ready_q[e] <= ord_place_tag[d];
      end
    end
  end

  // Move the write pointer and the count by the total
  assign ord_ready_pop = rdy_pop && (ord_ready_count_q != 7'd0);
  wire [6:0] ord_ready_count_add = ord_ready_count_q + {3'd0, ord_release_total};
  wire [6:0] ord_ready_count_n = ord_ready_pop ? ord_ready_count_add - 7'd1 : ord_ready_count_add;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_ready_wr_q <= 6'd0;
      ord_ready_rd_q <= 6'd0;
      ord_ready_rd_inc_q <= 6'd1;
      ord_ready_count_q <= 7'd0;
    end else begin
      ord_ready_wr_q <= ord_ready_wr_q + {2'd0, ord_release_total};
      if (ord_ready_pop) begin
        ord_ready_rd_q <= ord_ready_rd_inc_q;
        ord_ready_rd_inc_q <= ord_ready_rd_inc_q + 6'd1;
      end
      ord_ready_count_q <= ord_ready_count_n;
    end
  end

  // Keep the queue head in a register, so a tracker looks up its tag state from flops. The
  // entries it may become are selected from flops ahead, and the late pop only chooses
  // between them. An entry written in this cycle can only become the head when the queue
  // holds no entry before it, and it then takes the first release.
  reg [TAG_W-1:0] ord_head_q;

  // Pick the first release straight from its register, because the packed places come too
  // late for the head and the tag lookups that it addresses
  reg [TAG_W-1:0] ord_first_tag;
  always @(*) begin
    ord_first_tag = ord_release_tag_s1[0+:TAG_W];
    for (l = NUM_SRC - 1; l >= 0; l = l - 1) begin
      if (ord_release_s1[l]) ord_first_tag = ord_release_tag_s1[TAG_W*l+:TAG_W];
    end
  end
  wire [TAG_W-1:0] ord_head_keep = (ord_ready_count_q == 7'd0) ? ord_first_tag :
      ord_ready_q[ord_ready_rd_q];
  wire [TAG_W-1:0] ord_head_step = (ord_ready_count_q == 7'd1) ? ord_first_tag :
      ord_ready_q[ord_ready_rd_inc_q];

  assign ord_head_next = ord_ready_pop ? ord_head_step : ord_head_keep;

  always @(posedge clk) begin
    ord_head_q <= ord_head_next;
  end

  assign rdy_valid = (ord_ready_count_q != 7'd0);
  assign rdy_tag = ord_head_q;
  assign rdy_tag_next = ord_head_next;

  generate
    if (NUM_TAG * TAG_W > 4096) begin : g_link_ram
      // Read the links at the queue head's next value in every cycle
      // A link written to the entry being read is forwarded here rather than by the RAM
      // wrapper, because both candidates of the head are compared ahead and the late pop only
      // selects. A link written in the cycle of the pop is taken from the write above.
      wire [TAG_W-1:0] ram_link;
      reg link_hit_q;
      reg [TAG_W-1:0] link_data_q;
      wire link_hit_step = ord_append && (ord_link_at == ord_head_step);
      wire link_hit_keep = ord_append && (ord_link_at == ord_head_keep);

      tbl_ram_2p #(
          .DEPTH (NUM_TAG),
          .WIDTH (TAG_W),
          .AW    (TAG_W),
          .BYPASS(0)
      ) u_next (
          .clk    (clk),
          .wr_en  (ord_append),
          .wr_addr(ord_link_at),
          .wr_data(alloc_tag),
          .rd_en  (1'b1),
          .rd_addr(ord_head_next),
          .rd_data(ram_link)
      );

      always @(posedge clk) begin
        link_hit_q <= ord_ready_pop ? link_hit_step : link_hit_keep;
        if (ord_append) link_data_q <= alloc_tag;
      end

      assign ord_head_link = link_hit_q ? link_data_q : ram_link;
    end else begin : g_link_flops
      // Small link arrays stay in flops, read at the head register
      reg [TAG_W*NUM_TAG-1:0] ord_next_q;
      always @(posedge clk) begin
        if (ord_append) ord_next_q[TAG_W*ord_link_at+:TAG_W] <= alloc_tag;
      end

      assign ord_head_link = ord_next_q[TAG_W*ord_head_q+:TAG_W];
    end
  endgenerate

endmodule
