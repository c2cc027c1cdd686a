// Thread pick and commit take of the reorder buffer.
module kv_rob_take
  import kv_pkg::*;
  import kv_rob_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  flags_t       [NUM_THREADS-1:0][      WIDTH-1:0] flag_q,
    input  gates_t       [NUM_THREADS-1:0]                  gates_q,
    input  logic         [NUM_THREADS-1:0]                  hold,           // commits nothing
    output logic         [NUM_THREADS-1:0]                  is_first,       // pick, one-hot
    output logic         [NUM_THREADS-1:0]                  is_second,
    output prefix_t                                         first_prefix,   // entries taken
    output prefix_t                                         second_prefix,
    output logic         [        WIDTH:0]                  first_hot,      // take, one-hot
    output prefix_t      [NUM_THREADS-1:0]                  first_limit,    // prefix if first
    output prefix_t      [NUM_THREADS-1:0][NUM_THREADS-1:0] second_limit,   // by first thread
    output logic         [NUM_THREADS-1:0][        WIDTH:0] take_hot,
    output take_t        [NUM_THREADS-1:0]                  count,
    output take_t        [NUM_THREADS-1:0]                  int_count,
    output take_t        [NUM_THREADS-1:0]                  fp_count,
    output take_t        [NUM_THREADS-1:0]                  load_count,
    output store_count_t [NUM_THREADS-1:0]                  store_count
);

  // READY PREFIX
  // An entry commits when it and every entry before it in the window is
  // valid, done, without fault or violation, and no mispredicted branch
  // lies before it.
  logic [NUM_THREADS-1:0][WIDTH-1:0] win_ready;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic prefix_ok;
      prefix_ok = 1'b1;
      for (int k = 0; k < WIDTH; k++) begin
        prefix_ok = prefix_ok && flag_q[t][k].valid && flag_q[t][k].done && !flag_q[t][k].fault
                    && !flag_q[t][k].viol;
        win_ready[t][k] = prefix_ok;
        prefix_ok = prefix_ok && !flag_q[t][k].mispredict;
      end
    end
  end

  // THREAD PICK
  // The rotation moves past the first thread of each commit cycle. The pick
  // is one-hot, so every select behind it is an AND-OR.
  tid_t                   rr_q;
  tid_t [NUM_THREADS-1:0] rank;  // place in the rotation
  logic [NUM_THREADS-1:0] eligible;
  logic                   first_valid;
  tid_t                   first;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      eligible[t] = win_ready[t][0] && !hold[t];
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      rank[t] = tid_t'(t) - rr_q;
    end
    first = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic none_ahead;
      logic one_ahead;
      none_ahead = 1'b1;
      one_ahead  = 1'b0;
      for (int j = 0; j < NUM_THREADS; j++) begin
        if (rank[j] < rank[t] && eligible[j]) begin
          one_ahead  = none_ahead;
          none_ahead = 1'b0;
        end
      end
      is_first[t] = eligible[t] && none_ahead;
      is_second[t] = eligible[t] && one_ahead;
      first = first | ({TID_W{is_first[t]}} & tid_t'(t));
    end
    first_valid = |is_first;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_q <= '0;
    end else if (first_valid) begin
      rr_q <= first + tid_t'(1);
    end
  end

  // COMMIT TAKE
  // A commit stops after the second store of the cycle, counted over both
  // threads. The entries a thread may commit form a prefix of its window,
  // kept as a thermometer for each number of stores still allowed. The
  // second thread's limit is worked out for every thread that could be
  // first, beside the pick, and its six slots are a bit-reversed mask of the
  // first thread's prefix, so no take passes through an adder before the
  // pointer muxes.
  prefix_t [NUM_THREADS-1:0][STORES_PER_CYCLE:0] ready_prefix;
  logic    [NUM_THREADS-1:0]                     one_store;  // first store ready
  logic    [NUM_THREADS-1:0]                     two_stores;  // second store ready
  prefix_t [NUM_THREADS-1:0]                     as_second;  // prefix if picked second
  prefix_t [NUM_THREADS-1:0]                     take_prefix;
  take_t   [NUM_THREADS-1:0]                     take;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int a = 0; a <= STORES_PER_CYCLE; a++) begin
        ready_prefix[t][a] = win_ready[t] & gates_q[t].gate[a];
      end
      one_store[t]   = |(win_ready[t] & gates_q[t].first);
      two_stores[t]  = |(win_ready[t] & gates_q[t].second);
      first_limit[t] = ready_prefix[t][STORES_PER_CYCLE];
    end

    for (int f = 0; f < NUM_THREADS; f++) begin
      prefix_t room;  // slots left after the first thread
      for (int k = 0; k < WIDTH; k++) begin
        room[k] = !ready_prefix[f][STORES_PER_CYCLE][WIDTH-1-k];
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (two_stores[f]) begin
          second_limit[f][t] = '0;
        end else if (one_store[f]) begin
          second_limit[f][t] = ready_prefix[t][1] & room;
        end else begin
          second_limit[f][t] = ready_prefix[t][2] & room;
        end
      end
    end

    first_prefix = '0;
    second_prefix = '0;
    first_hot = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      as_second[t] = '0;
      for (int f = 0; f < NUM_THREADS; f++) begin
        as_second[t] = as_second[t] | ({WIDTH{is_first[f]}} & second_limit[f][t]);
      end
      take_prefix[t] = ({WIDTH{is_first[t]}} & ready_prefix[t][STORES_PER_CYCLE])
                       | ({WIDTH{is_second[t]}} & as_second[t]);

      take[t] = '0;
      for (int n = 0; n <= WIDTH; n++) begin
        take_hot[t][n] = (n == 0 || take_prefix[t][n-1]) && (n == WIDTH || !take_prefix[t][n]);
        take[t] = take[t] | ({TAKE_W{take_hot[t][n]}} & take_t'(n));
      end

      first_prefix  = first_prefix | ({WIDTH{is_first[t]}} & take_prefix[t]);
      second_prefix = second_prefix | ({WIDTH{is_second[t]}} & take_prefix[t]);
      first_hot     = first_hot | ({(WIDTH + 1) {is_first[t]}} & take_hot[t]);
    end
  end

  // CLASS COUNTS
  // The counts of every prefix of each window, selected by the takes
  take_t        [NUM_THREADS-1:0][WIDTH:0] int_prefix;
  take_t        [NUM_THREADS-1:0][WIDTH:0] fp_prefix;
  take_t        [NUM_THREADS-1:0][WIDTH:0] load_prefix;
  store_count_t [NUM_THREADS-1:0][WIDTH:0] store_prefix;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      int_prefix[t][0] = '0;
      fp_prefix[t][0] = '0;
      load_prefix[t][0] = '0;
      store_prefix[t][0] = '0;
      for (int k = 0; k < WIDTH; k++) begin
        int_prefix[t][k+1] = int_prefix[t][k] + take_t'(flag_q[t][k].int_dst);
        fp_prefix[t][k+1] = fp_prefix[t][k] + take_t'(flag_q[t][k].fp_dst);
        load_prefix[t][k+1] = load_prefix[t][k] + take_t'(flag_q[t][k].load);
        store_prefix[t][k+1] = store_prefix[t][k] + store_count_t'(flag_q[t][k].store);
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      count[t] = take[t];
      int_count[t] = '0;
      fp_count[t] = '0;
      load_count[t] = '0;
      store_count[t] = '0;
      for (int n = 1; n <= WIDTH; n++) begin
        int_count[t] = int_count[t] | ({TAKE_W{take_hot[t][n]}} & int_prefix[t][n]);
        fp_count[t] = fp_count[t] | ({TAKE_W{take_hot[t][n]}} & fp_prefix[t][n]);
        load_count[t] = load_count[t] | ({TAKE_W{take_hot[t][n]}} & load_prefix[t][n]);
        store_count[t] = store_count[t] | ({2{take_hot[t][n]}} & store_prefix[t][n]);
      end
    end
  end

endmodule
