// Switch-port arbiter review tests

  // VC 0 at 255 beside seven VCs at 3, every stream kept full with 17-slot messages
  task automatic test_review_weight_255_3_17();
    test_fault_weights(8'hFF, 32'h0303_03FF, 32'h0303_0303, 16, 2000, 10000);
  endtask

  // Two paced VCs, one of them at 223 with 1-slot messages, beside six kept full, L = 200
  task automatic test_review_share_paced_223();
    fill_source(0, 10, 0);
    fill_source(1, 12, 0);
    fill_source(2, 3, 514);
    fill_source(3, 5, 0);
    fill_source(4, 12, 0);
    fill_source(5, 16, 0);
    fill_source(6, 11, 0);
    fill_source(7, 1, 250);
    test_fill(200, 32'h013F_0111, 32'hDF02_0426, FILL_WARMUP_CYCLES, window);
  endtask
