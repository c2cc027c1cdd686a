// Commit slots, store releases and the registered commit report.
module kv_rob_report
  import kv_pkg::*;
  import kv_rob_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  tid_t                                           first,
    input  logic        [            WIDTH-1:0]            first_prefix,   // entries taken
    input  logic        [              WIDTH:0]            first_hot,      // take, one-hot
    input  tid_t                                           second,
    input  logic        [            WIDTH-1:0]            second_prefix,
    input  rob_id_t     [      NUM_THREADS-1:0][WIDTH-1:0] win_id,
    input  logic        [      NUM_THREADS-1:0][WIDTH-1:0] win_store,
    input  sq_id_t      [      NUM_THREADS-1:0][WIDTH-1:0] win_sq,
    input  payload_t    [     COMMIT_ROLES-1:0][BANKS-1:0] view,
    output commit_t     [            WIDTH-1:0]            cm,             // commit cycle
    output ptag_t       [            WIDTH-1:0]            old_tag,
    output commit_t     [            WIDTH-1:0]            cm_report,      // one cycle later
    output st_release_t [NUM_STORE_RELEASE-1:0]            st_release
);

  // SLOTS
  // Slot i holds entry i of the first thread inside the first thread's
  // prefix, and entry i - n of the second thread after a first take of n.
  // The prefix masks and the one-hot first take select, so no slot waits
  // for a subtract of the binary takes.
  logic     [WIDTH-1:0] slot_valid;
  tid_t     [WIDTH-1:0] slot_tid;
  rob_id_t  [WIDTH-1:0] slot_id;
  logic     [WIDTH-1:0] slot_store;
  sq_id_t   [WIDTH-1:0] slot_sq;
  payload_t [WIDTH-1:0] slot_payload;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      logic     later_valid;
      rob_id_t  later_id;
      logic     later_store;
      sq_id_t   later_sq;
      payload_t later_payload;
      later_valid = 1'b0;
      later_id = '0;
      later_store = 1'b0;
      later_sq = '0;
      later_payload = '0;
      for (int n = 0; n <= i; n++) begin
        if (first_hot[n]) begin
          later_valid = later_valid | second_prefix[i-n];
          later_id = later_id | win_id[second][i-n];
          later_store = later_store | win_store[second][i-n];
          later_sq = later_sq | win_sq[second][i-n];
          later_payload = later_payload | view[SECOND_ROLE][i-n];
        end
      end
      if (first_prefix[i]) begin
        slot_valid[i] = 1'b1;
        slot_tid[i] = first;
        slot_id[i] = win_id[first][i];
        slot_store[i] = win_store[first][i];
        slot_sq[i] = win_sq[first][i];
        slot_payload[i] = view[FIRST_ROLE][i];
      end else begin
        slot_valid[i] = later_valid;
        slot_tid[i] = second;
        slot_id[i] = later_id;
        slot_store[i] = later_store;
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
  // Release slots and fields come from the class flags and the window, so no
  // release waits for the payload read.
  st_release_t [NUM_STORE_RELEASE-1:0] release_now;
  logic [NUM_STORE_RELEASE-1:0][WIDTH-1:0] release_hot;  // slot of each release

  always_comb begin
    int unsigned releases;
    release_hot = '0;
    releases = 0;
    for (int i = 0; i < WIDTH; i++) begin
      if (slot_valid[i] && slot_store[i]) begin
        if (releases < NUM_STORE_RELEASE) begin
          release_hot[releases][i] = 1'b1;
        end
        releases++;
      end
    end
  end

  always_comb begin
    for (int j = 0; j < NUM_STORE_RELEASE; j++) begin
      release_now[j] = '0;
      release_now[j].valid = release_hot[j] != '0;
      for (int i = 0; i < WIDTH; i++) begin
        if (release_hot[j][i]) begin
          release_now[j].tid   = release_now[j].tid | slot_tid[i];
          release_now[j].rob   = release_now[j].rob | slot_id[i];
          release_now[j].sq_id = release_now[j].sq_id | slot_sq[i];
        end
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
