// Value in-flight record testbench

module tb_sbp_vp_record;
  import sbp_pkg::*;
  import sbp_vp_pkg::*;

  localparam int unsigned Depth = FtqDepth;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = Cycles + 100;
  localparam int unsigned Sets = 2;
  localparam int unsigned Tags = 2;

  logic                           clk;
  logic                           rst_n;
  logic                           write;
  ftq_idx_t                       write_idx;
  vp_record_t                     write_rec;
  commit_lane_t [CommitLanes-1:0] commit;
  logic         [CommitLanes-1:0] train_valid;
  vp_train_t    [CommitLanes-1:0] train;
  logic                           redirect_valid;
  ftq_idx_t                       redirect_idx;
  offset_t                        redirect_off;
  logic                           retire_valid;
  ftq_idx_t                       retire_idx;
  ftq_idx_t                       head;
  vp_set_idx_t                    query_set;
  vp_tag_t                        query_tag;
  offset_t      [     VpWays-1:0] query_off;
  vp_count_t    [     VpWays-1:0] query_count;
  logic         [     VpWays-1:0] query_uncounted;
  logic                           busy;

  sbp_vp_record dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .write_i          (write),
      .write_idx_i      (write_idx),
      .write_rec_i      (write_rec),
      .commit_i         (commit),
      .train_valid_o    (train_valid),
      .train_o          (train),
      .redirect_valid_i (redirect_valid),
      .redirect_idx_i   (redirect_idx),
      .redirect_off_i   (redirect_off),
      .retire_valid_i   (retire_valid),
      .retire_idx_i     (retire_idx),
      .ftq_head_i       (head),
      .query_set_i      (query_set),
      .query_tag_i      (query_tag),
      .query_off_i      (query_off),
      .query_count_o    (query_count),
      .query_uncounted_o(query_uncounted),
      .busy_o           (busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Record model, after the Value Predictor chapter, section In-flight count
  vp_record_t                         model                  [Depth];
  bit                                 closing                [Depth];
  int                                 next_off               [Depth];
  offset_t                            predicted_end          [Depth];
  bit           [VpLoadsPerBlock-1:0] slot_done              [Depth];
  commit_lane_t [    CommitLanes-1:0] commit_q;
  logic                               retire_valid_q;
  ftq_idx_t                           retire_idx_q;

  int unsigned                        errors;
  int unsigned                        n_queries_counted;
  int unsigned                        n_queries_after_commit;
  int unsigned                        n_queries_uncounted;
  int unsigned                        n_trainings;
  int unsigned                        n_owned;
  int unsigned                        n_redirects;
  int unsigned                        n_redirects_past_end;
  int unsigned                        n_queries_past_end;
  int unsigned                        n_retires;

  function automatic int age(ftq_idx_t idx, ftq_idx_t from);
    return int'(idx) >= int'(from) ? int'(idx) - int'(from) : int'(idx) + Depth - int'(from);
  endfunction

  task automatic expect_equal(string name, logic [63:0] actual, logic [63:0] expected, int cycle);
    if (actual != expected) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR cycle %0d: %s is %0d, expected %0d", cycle, name, actual, expected);
      end
    end
  endtask

  // Pick a live record to aim at, or -1
  function automatic int live_entry(bit open);
    int found[$];
    for (int e = 0; e < Depth; e++) begin
      if (model[e].valid && !(open && closing[e])) found.push_back(e);
    end
    return found.size() == 0 ? -1 : found[$urandom_range(0, found.size()-1)];
  endfunction

  // Check the answers of the present cycle against the model
  task automatic check_outputs(int cycle);
    for (int w = 0; w < VpWays; w++) begin
      int count = 0;
      bit uncounted = 1'b0;
      bit uncounted_predicted = 1'b0;
      bit after_commit = 1'b0;
      for (int e = 0; e < Depth; e++) begin
        bit owned = 1'b0;
        if (!model[e].valid || model[e].set != query_set || model[e].tag != query_tag) continue;
        for (int s = 0; s < VpLoadsPerBlock; s++) begin
          if (model[e].slot_valid[s] && model[e].slot_off[s] == query_off[w]) owned = 1'b1;
          if (slot_done[e][s] && model[e].slot_off[s] == query_off[w]) after_commit = 1'b1;
        end
        if (owned) count++;
        if (!owned && query_off[w] >= model[e].start_off && query_off[w] <= model[e].end_off) begin
          uncounted = 1'b1;
        end
        if (!owned && query_off[w] >= model[e].start_off && query_off[w] <= predicted_end[e]) begin
          uncounted_predicted = 1'b1;
        end
      end
      expect_equal($sformatf("query_count_o[%0d]", w), 64'(query_count[w]), 64'(count), cycle);
      expect_equal($sformatf("query_uncounted_o[%0d]", w), 64'(query_uncounted[w]), 64'(uncounted),
                   cycle);
      n_queries_counted += count > 0;
      n_queries_after_commit += after_commit;
      n_queries_uncounted += uncounted;
      n_queries_past_end += uncounted && !uncounted_predicted;
    end

    for (int l = 0; l < CommitLanes; l++) begin
      vp_record_t rec = model[commit_q[l].ftq_idx];
      bit expected = commit_q[l].valid && commit_q[l].is_load && rec.valid;
      bit owned = 1'b0;
      for (int s = 0; s < VpLoadsPerBlock; s++) begin
        if (rec.slot_valid[s] && rec.slot_off[s] == commit_q[l].offset) owned = 1'b1;
      end
      expect_equal($sformatf("train_valid_o[%0d]", l), 64'(train_valid[l]), 64'(expected), cycle);
      if (expected && train_valid[l]) begin
        expect_equal($sformatf("train_o[%0d].set", l), 64'(train[l].set), 64'(rec.set), cycle);
        expect_equal($sformatf("train_o[%0d].tag", l), 64'(train[l].tag), 64'(rec.tag), cycle);
        expect_equal($sformatf("train_o[%0d].offset", l), 64'(train[l].offset),
                     64'(commit_q[l].offset), cycle);
        expect_equal($sformatf("train_o[%0d].value", l), 64'(train[l].value),
                     64'(commit_q[l].value), cycle);
        expect_equal($sformatf("train_o[%0d].owned", l), 64'(train[l].owned), 64'(owned), cycle);
        expect_equal($sformatf("train_o[%0d].op", l), 64'(train[l].op), 64'(OP_TRAIN), cycle);
        n_trainings++;
        n_owned += owned;
      end
    end
    begin
      bit lanes_valid = 1'b0;
      for (int l = 0; l < CommitLanes; l++) lanes_valid |= commit_q[l].valid;
      expect_equal("busy_o", 64'(busy), 64'(lanes_valid || retire_valid_q), cycle);
    end
  endtask

  // Apply the registered lanes, the redirect, the registered retire and the write, in that order
  task automatic update_model();
    for (int e = 0; e < Depth; e++) begin
      for (int l = 0; l < CommitLanes; l++) begin
        if (!commit_q[l].valid || commit_q[l].ftq_idx != ftq_idx_t'(e)) continue;
        if (commit_q[l].is_load) begin
          for (int s = 0; s < VpLoadsPerBlock; s++) begin
            if (model[e].slot_off[s] == commit_q[l].offset) begin
              slot_done[e][s] = slot_done[e][s] | model[e].slot_valid[s];
              model[e].slot_valid[s] = 1'b0;
            end
          end
        end
        if (commit_q[l].last || commit_q[l].offset == offset_t'(HalfwordsPerWindow - 1)) begin
          model[e].valid = 1'b0;
        end else begin
          model[e].start_off = commit_q[l].offset + 1'b1;
        end
      end

      if (redirect_valid) begin
        if (age(ftq_idx_t'(e), head) > age(redirect_idx, head)) model[e].valid = 1'b0;
        if (redirect_idx == ftq_idx_t'(e)) begin
          for (int s = 0; s < VpLoadsPerBlock; s++) begin
            if (model[e].slot_off[s] > redirect_off) model[e].slot_valid[s] = 1'b0;
          end
          model[e].end_off = redirect_off;
          if (predicted_end[e] > redirect_off) predicted_end[e] = redirect_off;
        end
      end

      if (retire_valid_q && retire_idx_q == ftq_idx_t'(e)) model[e].valid = 1'b0;

      if (write && write_idx == ftq_idx_t'(e)) begin
        model[e] = write_rec;
        closing[e] = 1'b0;
        next_off[e] = int'(write_rec.start_off);
        predicted_end[e] = write_rec.end_off;
        slot_done[e] = '0;
      end
      if (!model[e].valid) closing[e] = 1'b1;
    end
    commit_q = commit;
    retire_valid_q = retire_valid;
    retire_idx_q = retire_idx;
  endtask

  // Choose the inputs of one cycle within the rules of the record's assertions
  task automatic drive_inputs();
    int free  [$];
    int e;
    int lanes;
    write = 1'b0;
    write_idx = '0;
    write_rec = '0;
    commit = '0;
    redirect_valid = 1'b0;
    redirect_idx = '0;
    redirect_off = '0;
    retire_valid = 1'b0;
    retire_idx = '0;

    // Write a free record
    for (int i = 0; i < Depth; i++) begin
      if (!model[i].valid) free.push_back(i);
    end
    if (free.size() > 0 && $urandom_range(0, 99) < 40) begin
      int start = $urandom_range(0, 11);
      int stop = $urandom_range(start, HalfwordsPerWindow - 1);
      write = 1'b1;
      write_idx = ftq_idx_t'(free[$urandom_range(0, free.size()-1)]);
      write_rec.valid = 1'b1;
      write_rec.set = vp_set_idx_t'($urandom_range(0, Sets - 1));
      write_rec.tag = vp_tag_t'($urandom_range(0, Tags - 1));
      write_rec.start_off = offset_t'(start);
      write_rec.end_off = offset_t'(stop);
      write_rec.slot_off[0] = offset_t'($urandom_range(start, stop));
      write_rec.slot_off[1] = offset_t'($urandom_range(start, stop));
      write_rec.slot_valid[0] = $urandom_range(0, 3) != 0;
      write_rec.slot_valid[1] = $urandom_range(0, 3) != 0 &&
          write_rec.slot_off[1] != write_rec.slot_off[0];
    end

    // Redirect or commit, never both, so that every committed load finds its record. A redirect
    // names an instruction that has not committed, so its offset lies above every committed one.
    // Half of the redirects of an open record lie past its end, where its block runs on.
    if ($urandom_range(0, 99) < 5) begin
      e = live_entry(1'b0);
      if (e >= 0 && !(write && int'(write_idx) == e)) begin
        int low = next_off[e];
        int high = int'(model[e].end_off);
        if (!closing[e] && high < HalfwordsPerWindow - 1 && $urandom_range(0, 1) != 0) begin
          low  = high + 1 > low ? high + 1 : low;
          high = HalfwordsPerWindow - 1;
        end
        if (low <= high) begin
          redirect_valid = 1'b1;
          redirect_idx   = ftq_idx_t'(e);
          redirect_off   = offset_t'($urandom_range(low, high));
          n_redirects++;
          n_redirects_past_end += redirect_off > model[e].end_off;
        end
      end
    end else begin
      lanes = $urandom_range(0, CommitLanes);
      for (int l = 0; l < lanes; l++) begin
        int off;
        e = live_entry(1'b1);
        if (e < 0 || next_off[e] > int'(model[e].end_off)) continue;
        off = next_off[e];
        for (int s = 0; s < VpLoadsPerBlock; s++) begin
          int slot_off = int'(model[e].slot_off[s]);
          if (model[e].slot_valid[s] && slot_off >= off && $urandom_range(0, 1) != 0) begin
            off = slot_off;
          end
        end
        if ($urandom_range(0, 3) == 0) off = $urandom_range(off, int'(model[e].end_off));
        commit[l].valid = 1'b1;
        commit[l].ftq_idx = ftq_idx_t'(e);
        commit[l].offset = offset_t'(off);
        commit[l].is_load = $urandom_range(0, 3) != 0;
        commit[l].value = {$urandom(), $urandom()};
        commit[l].last = off == int'(model[e].end_off) || $urandom_range(0, 9) == 0;
        next_off[e] = off + 1;
        if (commit[l].last) closing[e] = 1'b1;
      end
    end

    // Retire a record that no lane of this cycle names
    if ($urandom_range(0, 99) < 8) begin
      e = live_entry(1'b1);
      if (e >= 0) begin
        for (int l = 0; l < CommitLanes; l++) begin
          if (commit[l].valid && int'(commit[l].ftq_idx) == e) e = -1;
        end
      end
      if (e >= 0) begin
        retire_valid = 1'b1;
        retire_idx   = ftq_idx_t'(e);
        closing[e]   = 1'b1;
        n_retires++;
      end
    end

    // Query a window that a live record holds, most of the time
    e = live_entry(1'b0);
    if (e >= 0 && $urandom_range(0, 3) != 0) begin
      query_set = model[e].set;
      query_tag = model[e].tag;
      for (int w = 0; w < VpWays; w++) begin
        query_off[w] = $urandom_range(0, 1) != 0 ?
            model[e].slot_off[$urandom_range(0, VpLoadsPerBlock-1)] :
            offset_t'($urandom_range(0, HalfwordsPerWindow - 1));
      end
    end else begin
      query_set = vp_set_idx_t'($urandom_range(0, Sets - 1));
      query_tag = vp_tag_t'($urandom_range(0, Tags - 1));
      for (int w = 0; w < VpWays; w++) begin
        query_off[w] = offset_t'($urandom_range(0, HalfwordsPerWindow - 1));
      end
    end
    if ($urandom_range(0, 99) == 0) head = ftq_idx_t'($urandom_range(0, Depth - 1));
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_sbp_vp_record: seed %0d", seed);
    errors = 0;

    // Reset with every input idle
    for (int e = 0; e < Depth; e++) begin
      model[e] = '0;
      closing[e] = 1'b1;
      next_off[e] = 0;
      predicted_end[e] = '0;
      slot_done[e] = '0;
    end
    commit_q = '0;
    retire_valid_q = 1'b0;
    retire_idx_q = '0;
    write = 1'b0;
    write_idx = '0;
    write_rec = '0;
    commit = '0;
    redirect_valid = 1'b0;
    redirect_idx = '0;
    redirect_off = '0;
    retire_valid = 1'b0;
    retire_idx = '0;
    head = '0;
    query_set = '0;
    query_tag = '0;
    query_off = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // Run random writes, commits, redirects and retires
    $display("test: %0d cycles of random record traffic", Cycles);
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      drive_inputs();
      #1;
      check_outputs(cycle);
      update_model();
      @(posedge clk);
      #1;
      if (cycle % 5000 == 4999) begin
        $display("tb_sbp_vp_record: cycle %0d, %0d errors", cycle + 1, errors);
      end
    end

    $display(
        "tb_sbp_vp_record: %0d counted queries, %0d of them at a committed slot, %0d uncounted",
        n_queries_counted, n_queries_after_commit, n_queries_uncounted);
    $display(
        "tb_sbp_vp_record: %0d trainings, %0d owned, %0d redirects (%0d past the end), %0d retires",
        n_trainings, n_owned, n_redirects, n_redirects_past_end, n_retires);
    $display("tb_sbp_vp_record: %0d queries uncounted only past a predicted end",
             n_queries_past_end);
    if (n_queries_after_commit == 0 || n_queries_counted == 0 || n_queries_uncounted == 0 ||
        n_owned == 0 || n_owned == n_trainings || n_redirects == 0 || n_redirects_past_end == 0 ||
        n_queries_past_end == 0 || n_retires == 0) begin
      $display("ERROR: a kind of event never happened");
      errors++;
    end
    if (errors != 0) $fatal(1, "tb_sbp_vp_record: FAILED with %0d errors", errors);
    $display("tb_sbp_vp_record: PASSED");
    $finish;
  end

  initial begin
    #(10 * WatchdogCycles + 100);
    $fatal(1, "tb_sbp_vp_record: FAIL, cycle watchdog expired");
  end

endmodule
