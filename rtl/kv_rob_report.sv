// Commit slots, store releases and the registered commit report.
module kv_rob_report
  import kv_pkg::*;
  import kv_rob_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic        [      NUM_THREADS-1:0]            is_first,       // pick, one-hot
    input  logic        [      NUM_THREADS-1:0]            is_second,
    input  logic        [            WIDTH-1:0]            first_prefix,   // entries taken
    input  logic        [              WIDTH:0]            first_hot,      // take, one-hot
    input  logic        [            WIDTH-1:0]            second_prefix,
    input  rob_id_t     [      NUM_THREADS-1:0][WIDTH-1:0] win_id,
    input  logic        [      NUM_THREADS-1:0][WIDTH-1:0] win_store,
    input  sq_id_t      [      NUM_THREADS-1:0][WIDTH-1:0] win_sq,
    input  payload_t    [      NUM_THREADS-1:0][BANKS-1:0] view,
    output commit_t     [            WIDTH-1:0]            cm,             // commit cycle
    output ptag_t       [            WIDTH-1:0]            old_tag,
    output commit_t     [            WIDTH-1:0]            cm_report,      // one cycle later
    output st_release_t [NUM_STORE_RELEASE-1:0]            st_release
);

  // The release order below is written out for two releases a cycle.
  if (NUM_STORE_RELEASE != 2) begin : g_release_check
    $error("the store release order assumes two releases a cycle");
  end

  // WINDOWS OF THE TWO PICKED THREADS
  // A window entry is the n-th store of its window when n stores come before
  // it. These are worked out for every thread ahead of the pick.
  logic     [      NUM_THREADS-1:0][NUM_STORE_RELEASE-1:0][WIDTH-1:0] nth_store;
  tid_t                                                               first;
  tid_t                                                               second;
  rob_id_t  [            WIDTH-1:0]                                   first_id;
  rob_id_t  [            WIDTH-1:0]                                   second_id;
  sq_id_t   [            WIDTH-1:0]                                   first_sq;
  sq_id_t   [            WIDTH-1:0]                                   second_sq;
  payload_t [            WIDTH-1:0]                                   first_payload;
  payload_t [            WIDTH-1:0]                                   second_payload;
  logic     [NUM_STORE_RELEASE-1:0][            WIDTH-1:0]            first_nth;
  logic     [NUM_STORE_RELEASE-1:0][            WIDTH-1:0]            second_nth;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      int unsigned stores;
      stores = 0;
      for (int k = 0; k < WIDTH; k++) begin
        for (int j = 0; j < NUM_STORE_RELEASE; j++) begin
          nth_store[t][j][k] = win_store[t][k] && stores == j;
        end
        if (win_store[t][k]) stores++;
      end
    end

    first = '0;
    second = '0;
    first_id = '0;
    second_id = '0;
    first_sq = '0;
    second_sq = '0;
    first_payload = '0;
    second_payload = '0;
    first_nth = '0;
    second_nth = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      first  = first | ({TID_W{is_first[t]}} & tid_t'(t));
      second = second | ({TID_W{is_second[t]}} & tid_t'(t));
      for (int k = 0; k < WIDTH; k++) begin
        first_id[k] = first_id[k] | ({$bits(rob_id_t) {is_first[t]}} & win_id[t][k]);
        second_id[k] = second_id[k] | ({$bits(rob_id_t) {is_second[t]}} & win_id[t][k]);
        first_sq[k] = first_sq[k] | ({SQ_ID_W{is_first[t]}} & win_sq[t][k]);
        second_sq[k] = second_sq[k] | ({SQ_ID_W{is_second[t]}} & win_sq[t][k]);
        first_payload[k] = first_payload[k] | ({$bits(payload_t) {is_first[t]}} & view[t][k]);
        second_payload[k] = second_payload[k] | ({$bits(payload_t) {is_second[t]}} & view[t][k]);
      end
      for (int j = 0; j < NUM_STORE_RELEASE; j++) begin
        first_nth[j]  = first_nth[j] | ({WIDTH{is_first[t]}} & nth_store[t][j]);
        second_nth[j] = second_nth[j] | ({WIDTH{is_second[t]}} & nth_store[t][j]);
      end
    end
  end

  // SLOTS
  // Slot i holds entry i of the first thread inside the first thread's
  // prefix, and entry i - n of the second thread after a first take of n.
  // The prefix masks and the one-hot first take select, so no slot waits
  // for a subtract of the binary takes.
  logic     [WIDTH-1:0] slot_valid;
  tid_t     [WIDTH-1:0] slot_tid;
  rob_id_t  [WIDTH-1:0] slot_id;
  payload_t [WIDTH-1:0] slot_payload;
  sq_id_t   [WIDTH-1:0] slot_sq;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      logic     later_valid;
      rob_id_t  later_id;
      sq_id_t   later_sq;
      payload_t later_payload;
      later_valid = 1'b0;
      later_id = '0;
      later_sq = '0;
      later_payload = '0;
      for (int n = 0; n <= i; n++) begin
        if (first_hot[n]) begin
          later_valid = later_valid | second_prefix[i-n];
          later_id = later_id | second_id[i-n];
          later_sq = later_sq | second_sq[i-n];
          later_payload = later_payload | second_payload[i-n];
        end
      end
      if (first_prefix[i]) begin
        slot_valid[i] = 1'b1;
        slot_tid[i] = first;
        slot_id[i] = first_id[i];
        slot_sq[i] = first_sq[i];
        slot_payload[i] = first_payload[i];
      end else begin
        slot_valid[i] = later_valid;
        slot_tid[i] = second;
        slot_id[i] = later_id;
        slot_sq[i] = later_sq;
        slot_payload[i] = later_payload;
      end
    end
  end

  // COMMIT PORT
  // Fields of an empty slot are driven to zero, because the payload is not reset.
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      cm[i] = '0;
      old_tag[i] = '0;
      if (slot_valid[i]) begin
        cm[i].valid = 1'b1;
        cm[i].tid = slot_tid[i];
        cm[i].rob = slot_id[i];
        cm[i].pc = slot_payload[i].pc;
        cm[i].dst_valid = slot_payload[i].dst_valid;
        cm[i].dst_class = slot_payload[i].dst_class;
        cm[i].dst_areg = slot_payload[i].dst_areg;
        cm[i].dst_tag = slot_payload[i].dst_tag;
        cm[i].is_load = slot_payload[i].is_load;
        cm[i].is_store = slot_payload[i].is_store;
        cm[i].lq_id = slot_payload[i].lq_id;
        cm[i].sq_id = slot_sq[i];
        old_tag[i] = slot_payload[i].old_tag;
      end
    end
  end

  // STORE RELEASES
  // The first release is the first store of the first thread's take, or
  // else of the second thread's. The second release follows the same order.
  // Stores and their fields come from the class flags and the window, so
  // only the take masks select here.
  st_release_t [NUM_STORE_RELEASE-1:0] first_store;
  st_release_t [NUM_STORE_RELEASE-1:0] second_store;
  st_release_t [NUM_STORE_RELEASE-1:0] release_now;

  always_comb begin
    for (int j = 0; j < NUM_STORE_RELEASE; j++) begin
      first_store[j] = '0;
      second_store[j] = '0;
      first_store[j].tid = first;
      second_store[j].tid = second;
      for (int k = 0; k < WIDTH; k++) begin
        first_store[j].valid = first_store[j].valid | (first_nth[j][k] & first_prefix[k]);
        first_store[j].rob = first_store[j].rob |
            ({$bits(rob_id_t) {first_nth[j][k]}} & first_id[k]);
        first_store[j].sq_id = first_store[j].sq_id | ({SQ_ID_W{first_nth[j][k]}} & first_sq[k]);
        second_store[j].valid = second_store[j].valid | (second_nth[j][k] & second_prefix[k]);
        second_store[j].rob = second_store[j].rob |
            ({$bits(rob_id_t) {second_nth[j][k]}} & second_id[k]);
        second_store[j].sq_id = second_store[j].sq_id | ({SQ_ID_W{second_nth[j][k]}} & second_sq[k]);
      end
    end

    release_now = '0;
    if (first_store[0].valid) begin
      release_now[0] = first_store[0];
      if (first_store[1].valid) begin
        release_now[1] = first_store[1];
      end else if (second_store[0].valid) begin
        release_now[1] = second_store[0];
      end
    end else if (second_store[0].valid) begin
      release_now[0] = second_store[0];
      if (second_store[1].valid) begin
        release_now[1] = second_store[1];
      end
    end
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cm_report  <= '0;
      st_release <= '0;
    end else begin
      cm_report  <= cm;
      st_release <= release_now;
    end
  end

endmodule
