// =============================================================================
// tb_fifo_check.sv : random check of one gy_fifo against a queue model
// =============================================================================

module tb_fifo_check #(
    parameter int WIDTH  = 16,
    parameter int DEPTH  = 8,
    parameter bit COMMIT = 1'b0,
    parameter int OPS    = 6000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  localparam int PtrWidth = $clog2(DEPTH) + 1;
  localparam bit UseRam = (WIDTH * DEPTH) > 4096;

  logic                rst_n;
  logic                push;
  logic [   WIDTH-1:0] push_data;
  logic                full;
  logic                pop;
  logic [   WIDTH-1:0] pop_data;
  logic                empty;
  logic [PtrWidth-1:0] count;
  logic [PtrWidth-1:0] committed_count;
  logic                mark;
  logic                rollback;
  logic                commit;

  gy_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .COMMIT(COMMIT)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .push           (push),
      .push_data      (push_data),
      .full           (full),
      .pop            (pop),
      .pop_data       (pop_data),
      .empty          (empty),
      .count          (count),
      .committed_count(committed_count),
      .mark           (mark),
      .rollback       (rollback),
      .commit         (commit)
  );

  // ---- Reference model -------------------------------------------------------
  // Written records in order, with the committed ones and the mark counted
  // from the head.
  logic [WIDTH-1:0] store          [$];
  int               commit_length;
  int               mark_length;
  bit               in_frame;
  bit               frame_marked;
  int               frame_left;
  int               stalled_cycles;

  int               pops_checked;
  int               full_seen;
  int               commits_seen;
  int               rollbacks_seen;
  int               overflow_kills;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i++) begin
      word[i] = 1'($urandom);
    end
    return word;
  endfunction

  task automatic fail(input string what);
    errors++;
    $display("FAIL: fifo %0dx%0d%s at %0t: %s", DEPTH, WIDTH, COMMIT ? " commit" : "", $time, what);
  endtask

  task automatic clear_model();
    store.delete();
    commit_length  = 0;
    mark_length    = 0;
    in_frame       = 1'b0;
    frame_marked   = 1'b0;
    frame_left     = 0;
    stalled_cycles = 0;
  endtask

  // Outputs after the last rising edge
  task automatic check_outputs();
    if (int'(count) != store.size()) begin
      fail($sformatf("count %0d, model holds %0d", count, store.size()));
    end
    if (int'(committed_count) != commit_length) begin
      fail($sformatf("committed_count %0d, model %0d", committed_count, commit_length));
    end
    if (full != (store.size() == DEPTH)) begin
      fail($sformatf("full %0b with %0d held", full, store.size()));
    end
    if (commit_length == 0 && !empty) begin
      fail("not empty with nothing committed");
    end
    if (!UseRam && empty != (commit_length == 0)) begin
      fail($sformatf("empty %0b with %0d committed", empty, commit_length));
    end
    if (!empty && pop_data !== store[0]) begin
      fail($sformatf("head %h, expected %h", pop_data, store[0]));
    end

    // A RAM-based FIFO may show a committed record two cycles late
    stalled_cycles = (empty && commit_length != 0) ? stalled_cycles + 1 : 0;
    if (stalled_cycles > 2) begin
      fail("committed record hidden for more than two cycles");
    end
  endtask

  // ---- Stimulus ----------------------------------------------------------------
  task automatic drive_cycle(input int op);
    int push_pct;
    int pop_pct;
    bit want_push;

    // Alternate filling and draining to reach full and empty
    push_pct  = ((op / 256) % 2 == 0) ? 80 : 25;
    pop_pct   = ((op / 256) % 2 == 0) ? 25 : 85;

    pop       = !empty && ($urandom_range(99) < pop_pct);
    push      = 1'b0;
    mark      = 1'b0;
    rollback  = 1'b0;
    commit    = 1'b0;
    push_data = random_word();
    want_push = $urandom_range(99) < push_pct;

    if (!COMMIT) begin
      push = want_push && !full;
    end else begin
      // Frame end, then a new frame may start in the same cycle
      if (in_frame && frame_left == 0) begin
        if ($urandom_range(99) < 75) begin
          commit = 1'b1;
        end else begin
          rollback = 1'b1;
        end
        in_frame = 1'b0;
      end

      // A frame is marked when it starts or, as the deframer does, with its
      // first record, and it may end with no record at all.
      if (!in_frame && $urandom_range(99) < 40) begin
        in_frame     = 1'b1;
        frame_marked = $urandom_range(1) == 1;
        mark         = frame_marked;
        frame_left   = ($urandom_range(99) < 90) ? $urandom_range(8) : $urandom_range(DEPTH + 4, 1);
      end

      // A record that does not fit kills its open frame. A frame that starts
      // in this cycle, or a cycle that already ends one, waits instead.
      if (in_frame && want_push && frame_left > 0) begin
        if (full && !rollback && !commit && !mark) begin
          rollback = 1'b1;
          in_frame = 1'b0;
          overflow_kills++;
        end else if (!full) begin
          push = 1'b1;
          frame_left--;
          if (!frame_marked) begin
            mark         = 1'b1;
            frame_marked = 1'b1;
          end
        end
      end
    end
  endtask

  // Model update in the order the FIFO applies a cycle. A pop that the model
  // cannot match is an error and leaves the model as it was, because popping
  // an empty queue would spin the rollback loop without advancing time, where
  // the cycle watchdog cannot end it.
  task automatic update_model();
    if (pop && commit_length == 0) begin
      fail("pop with no committed record in the model");
    end else if (pop) begin
      pops_checked++;
      void'(store.pop_front());
      commit_length--;
      mark_length--;
    end
    if (rollback) begin
      rollbacks_seen++;
      while (store.size() > mark_length && store.size() > 0) begin
        void'(store.pop_back());
      end
    end
    if (commit) begin
      commits_seen++;
      commit_length = store.size();
      mark_length   = store.size();
    end
    if (mark) begin
      mark_length = store.size();
    end
    if (push) begin
      store.push_back(push_data);
      if (!COMMIT) begin
        commit_length = store.size();
      end
    end
  endtask

  // ---- Sequence ----------------------------------------------------------------
  initial begin
    rst_n          = 1'b0;
    push           = 1'b0;
    pop            = 1'b0;
    mark           = 1'b0;
    rollback       = 1'b0;
    commit         = 1'b0;
    push_data      = '0;
    done           = 1'b0;
    errors         = 0;
    pops_checked   = 0;
    full_seen      = 0;
    commits_seen   = 0;
    rollbacks_seen = 0;
    overflow_kills = 0;
    clear_model();

    wait (start);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      check_outputs();
      if (full) begin
        full_seen++;
      end

      // Reset in mid-traffic, then traffic from the first cycle after it
      if (op == OPS / 2) begin
        rst_n    = 1'b0;
        push     = 1'b0;
        pop      = 1'b0;
        mark     = 1'b0;
        rollback = 1'b0;
        commit   = 1'b0;
        clear_model();
        #1;
        if (count != '0 || committed_count != '0 || !empty || full) begin
          fail("state not cleared by reset");
        end
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        check_outputs();
      end

      drive_cycle(op);
      update_model();
    end

    // Close the open frame and drain
    @(negedge clk);
    check_outputs();
    push     = 1'b0;
    mark     = 1'b0;
    rollback = 1'b0;
    commit   = COMMIT && in_frame;
    pop      = !empty;
    update_model();
    for (int cycle = 0; cycle < 4 * DEPTH && (store.size() != 0); cycle++) begin
      @(negedge clk);
      check_outputs();
      commit = 1'b0;
      pop    = !empty;
      update_model();
    end
    @(negedge clk);
    check_outputs();
    pop = 1'b0;
    if (store.size() != 0) begin
      fail($sformatf("%0d records never drained", store.size()));
    end

    // Activity the run must have reached
    if (pops_checked < OPS / 8 || full_seen == 0) begin
      fail($sformatf("only %0d pops and %0d full cycles", pops_checked, full_seen));
    end
    if (COMMIT && (commits_seen < 20 || rollbacks_seen < 20 || overflow_kills == 0)) begin
      fail($sformatf(
           "only %0d commits, %0d rollbacks, %0d overflow kills",
           commits_seen,
           rollbacks_seen,
           overflow_kills
           ));
    end
    $display("fifo %0dx%0d%s: %0d pops, %0d full cycles, %0d commits, %0d rollbacks", DEPTH, WIDTH,
             COMMIT ? " commit" : "", pops_checked, full_seen, commits_seen, rollbacks_seen);
    done = 1'b1;
  end

endmodule
