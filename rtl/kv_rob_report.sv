// Commit slots, store releases and the registered commit report.
module kv_rob_report
  import kv_pkg::*;
  import kv_rob_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_THREADS-1:0] is_first,  // pick, one-hot
    input logic [NUM_THREADS-1:0] is_second,
    input logic [WIDTH-1:0] first_prefix,  // entries taken
    input logic [WIDTH:0] first_hot,  // take, one-hot
    input logic [WIDTH-1:0] second_prefix,
    input logic [NUM_THREADS-1:0][WIDTH-1:0] first_limit,  // prefix if first
    input logic [NUM_THREADS-1:0][NUM_THREADS-1:0][WIDTH-1:0] second_limit,
    input rob_id_t [NUM_THREADS-1:0][WIDTH-1:0] win_id,
    input logic [NUM_THREADS-1:0][WIDTH-1:0] win_store,
    input sq_id_t [NUM_THREADS-1:0][WIDTH-1:0] win_sq,
    input payload_t [NUM_THREADS-1:0][BANKS-1:0] view,
    output commit_t [WIDTH-1:0] cm,  // commit cycle
    output ptag_t [WIDTH-1:0] old_tag,
    output commit_t [WIDTH-1:0] cm_report,  // one cycle later
    output st_release_t [NUM_STORE_RELEASE-1:0] st_release
);

  // The release order below is written out for two releases a cycle.
  if (NUM_STORE_RELEASE != 2) begin : g_release_check
    $error("the store release order assumes two releases a cycle");
  end

  // WINDOWS OF THE TWO PICKED THREADS
  // A window entry is the n-th store of its window when n stores come before
  // it. These are worked out for every thread ahead of the pick.
  logic     [NUM_THREADS-1:0][NUM_STORE_RELEASE-1:0][WIDTH-1:0] nth_store;
  tid_t                                                         first;
  tid_t                                                         second;
  rob_id_t  [      WIDTH-1:0]                                   first_id;
  rob_id_t  [      WIDTH-1:0]                                   second_id;
  sq_id_t   [      WIDTH-1:0]                                   first_sq;
  sq_id_t   [      WIDTH-1:0]                                   second_sq;
  payload_t [      WIDTH-1:0]                                   first_payload;
  payload_t [      WIDTH-1:0]                                   second_payload;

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
  // else of the second thread's, and the second release is the next one in
  // the same order. Both are worked out for every pair of first and second
  // thread from the per-thread limits, beside the pick, so the pick only
  // selects one pair and the take masks stay off this path.
  localparam int unsigned PAIR_NONE = NUM_THREADS;  // no second thread

  typedef struct packed {
    rob_id_t rob;
    sq_id_t  sq_id;
  } store_ref_t;

  store_ref_t  [      NUM_THREADS-1:0][NUM_STORE_RELEASE-1:0]                        store_ref;
  logic        [      NUM_THREADS-1:0][NUM_STORE_RELEASE-1:0]                        lead_store;
  logic        [      NUM_THREADS-1:0][      NUM_THREADS-1:0][NUM_STORE_RELEASE-1:0] follow_store;
  st_release_t [      NUM_THREADS-1:0][        NUM_THREADS:0][NUM_STORE_RELEASE-1:0] pair_release;
  st_release_t [NUM_STORE_RELEASE-1:0]                                               release_now;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int j = 0; j < NUM_STORE_RELEASE; j++) begin
        store_ref[t][j]  = '0;
        lead_store[t][j] = 1'b0;
        for (int k = 0; k < WIDTH; k++) begin
          store_ref[t][j].rob = store_ref[t][j].rob |
              ({$bits(rob_id_t) {nth_store[t][j][k]}} & win_id[t][k]);
          store_ref[t][j].sq_id = store_ref[t][j].sq_id | ({SQ_ID_W{nth_store[t][j][k]}} & win_sq[t][k]);
          lead_store[t][j] = lead_store[t][j] | (nth_store[t][j][k] & first_limit[t][k]);
        end
        for (int f = 0; f < NUM_THREADS; f++) begin
          follow_store[f][t][j] = 1'b0;
          for (int k = 0; k < WIDTH; k++) begin
            follow_store[f][t][j] = follow_store[f][t][j] | (nth_store[t][j][k] & second_limit[f][t][k]);
          end
        end
      end
    end

    for (int f = 0; f < NUM_THREADS; f++) begin
      for (int s = 0; s <= NUM_THREADS; s++) begin
        st_release_t first_store [NUM_STORE_RELEASE];
        st_release_t second_store[NUM_STORE_RELEASE];
        for (int j = 0; j < NUM_STORE_RELEASE; j++) begin
          first_store[j] = '0;
          first_store[j].valid = lead_store[f][j];
          first_store[j].tid = tid_t'(f);
          first_store[j].rob = store_ref[f][j].rob;
          first_store[j].sq_id = store_ref[f][j].sq_id;
          second_store[j] = '0;
          if (s != PAIR_NONE && s != f) begin
            second_store[j].valid = follow_store[f][s][j];
            second_store[j].tid   = tid_t'(s);
            second_store[j].rob   = store_ref[s][j].rob;
            second_store[j].sq_id = store_ref[s][j].sq_id;
          end
        end
        pair_release[f][s] = '0;
        if (first_store[0].valid) begin
          pair_release[f][s][0] = first_store[0];
          if (first_store[1].valid) begin
            pair_release[f][s][1] = first_store[1];
          end else if (second_store[0].valid) begin
            pair_release[f][s][1] = second_store[0];
          end
        end else if (second_store[0].valid) begin
          pair_release[f][s][0] = second_store[0];
          if (second_store[1].valid) begin
            pair_release[f][s][1] = second_store[1];
          end
        end
      end
    end

    release_now = '0;
    for (int f = 0; f < NUM_THREADS; f++) begin
      for (int s = 0; s <= NUM_THREADS; s++) begin
        logic picked;
        picked = is_first[f] && ((s == PAIR_NONE) ? !(|is_second) : is_second[s]);
        release_now = release_now | ({$bits(release_now) {picked}} & pair_release[f][s]);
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
