// Memory scheduler with load shadow slots and replay.
module kv_mem_sched
  import kv_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    kv_cfg_if.unit cfg,
    kv_flush_if.unit flush,
    kv_iq_if.iq iq,
    kv_wake_if.sink wake,
    kv_wb_if.unit wbus,
    output wakeup_t [1:0] wake_out,
    output shadow_t close_mask,
    output shadow_t cancel_mask,
    kv_sel_if.sched sel,
    kv_perf_if.replay perf
);

  localparam int unsigned ENTRIES = MEM_IQ_ENTRIES;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned SRCS = 2;  // base, and store data
  localparam int unsigned PORTS = 3;
  localparam int unsigned SEL_ST = 2;  // select index of the store port
  localparam int unsigned INT_READS = 3;  // integer file ports shared by 4 to 6

  typedef logic [ENTRY_W-1:0] entry_t;

  // Issue fields that select passes on unchanged.
  typedef struct packed {
    uclass_e             uclass;
    logic [FUNC_W-1:0]   func;
    logic [IMM_W-1:0]    imm;
    logic                dst_valid;
    rclass_e             dst_class;
    ptag_t               dst_tag;
    logic                ckpt_valid;
    ckpt_id_t            ckpt;
    lq_id_t              lq_id;
    sq_id_t              sq_id;
  } payload_t;

  localparam int unsigned PAYLOAD_W = $bits(payload_t);

  // ENTRY STATE
  logic    [ENTRIES-1:0]                 valid_q;
  logic    [ENTRIES-1:0]                 issued_q;
  logic    [ENTRIES-1:0][1:0]            port_q;  // select index 0 to 2
  tid_t    [ENTRIES-1:0]                 tid_q;
  rob_id_t [ENTRIES-1:0]                 rob_q;
  logic    [ENTRIES-1:0][1:0]            int_reads_q;
  logic    [ENTRIES-1:0][SRCS-1:0]       src_valid_q;
  rclass_e [ENTRIES-1:0][SRCS-1:0]       src_class_q;
  ptag_t   [ENTRIES-1:0][SRCS-1:0]       src_tag_q;
  logic    [ENTRIES-1:0][SRCS-1:0]       src_ready_q;
  shadow_t [ENTRIES-1:0][SRCS-1:0]       src_shadow_q;

  logic    [ENTRIES-1:0]                 valid_d;
  logic    [ENTRIES-1:0]                 issued_d;
  logic    [ENTRIES-1:0][1:0]            port_d;
  tid_t    [ENTRIES-1:0]                 tid_d;
  rob_id_t [ENTRIES-1:0]                 rob_d;
  logic    [ENTRIES-1:0][1:0]            int_reads_d;
  logic    [ENTRIES-1:0][SRCS-1:0]       src_valid_d;
  rclass_e [ENTRIES-1:0][SRCS-1:0]       src_class_d;
  ptag_t   [ENTRIES-1:0][SRCS-1:0]       src_tag_d;
  logic    [ENTRIES-1:0][SRCS-1:0]       src_ready_d;
  shadow_t [ENTRIES-1:0][SRCS-1:0]       src_shadow_d;

  // Close and cancel come from the replay controller's flops and are used
  // here directly, not through the wakeup interface.
  shadow_t close_now;
  shadow_t cancel_now;

  // PER-ENTRY CONDITIONS
  logic    [ENTRIES-1:0] killed;
  logic    [ENTRIES-1:0] ready;
  logic    [ENTRIES-1:0] cancel_hit;
  shadow_t [ENTRIES-1:0] entry_shadow;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      killed[i] = valid_q[i] && is_killed(flush.kill[tid_q[i]], rob_q[i]);
      entry_shadow[i] = '0;
      ready[i] = 1'b1;
      for (int s = 0; s < SRCS; s++) begin
        if (src_valid_q[i][s]) begin
          ready[i] = ready[i] && src_ready_q[i][s];
          if (src_ready_q[i][s]) begin
            entry_shadow[i] = entry_shadow[i] | src_shadow_q[i][s];
          end
        end
      end
      cancel_hit[i] = valid_q[i] && ((entry_shadow[i] & cancel_now) != '0);
    end
  end

  // WRITE ALLOCATION
  // Each free entry learns how many free entries lie below it, up to WIDTH,
  // as a thermometer code from a parallel prefix, and write slot k takes the
  // free entry whose count equals the number of valid writes below k. A
  // write that this cycle's kill removes still takes its entry, which is
  // left free, so the kill compare stays out of the allocation path.
  localparam int unsigned LEVELS = $clog2(ENTRIES);

  typedef logic [WIDTH:1] therm_t;  // bit m: at least m free entries

  function automatic therm_t therm_add(input therm_t a, input therm_t b);
    therm_t sum;
    for (int m = 1; m <= WIDTH; m++) begin
      sum[m] = a[m] | b[m];
      for (int j = 1; j < m; j++) begin
        sum[m] = sum[m] | (a[j] & b[m-j]);
      end
    end
    return sum;
  endfunction

  logic      [WIDTH-1:0]                wr_ok;
  logic      [WIDTH-1:0][WIDTH-1:0]     wr_rank;  // one-hot
  entry_t    [WIDTH-1:0]                wr_entry_idx;
  logic      [WIDTH-1:0][ENTRIES-1:0]   alloc_slots;
  logic      [ENTRIES-1:0]              alloc;
  iq_entry_t [ENTRIES-1:0]              alloc_entry;
  therm_t    [ENTRIES-1:0]              free_below;
  logic      [ENTRIES-1:0][WIDTH-1:0]   free_rank;  // one-hot, zero past WIDTH - 1
  logic      [ENTRIES-1:0]              free;

  assign free = ~valid_q;

  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    therm_t [ENTRIES-1:0] count;  // free entries in the 2^l entries up to each one

    if (l == 0) begin : g_leaf
      always_comb begin
        for (int i = 0; i < ENTRIES; i++) begin
          count[i] = therm_t'(free[i]);
        end
      end
    end else begin : g_node
      always_comb begin
        for (int i = 0; i < ENTRIES; i++) begin
          count[i] = g_level[l-1].count[i];
          if (i >= (1 << (l - 1))) begin
            count[i] = therm_add(g_level[l-1].count[i], g_level[l-1].count[i-(1<<(l-1))]);
          end
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < WIDTH; k++) begin
      int below;
      wr_ok[k] = iq.wr_valid[k] &&
          !is_killed(flush.kill[iq.wr_entry[k].tid], iq.wr_entry[k].rob);
      below = 0;
      for (int m = 0; m < k; m++) begin
        below = below + int'(iq.wr_valid[m]);
      end
      wr_rank[k] = WIDTH'(1) << below;
    end
    for (int i = 0; i < ENTRIES; i++) begin
      free_below[i] = (i == 0) ? '0 : g_level[LEVELS].count[i-1];
      for (int r = 0; r < WIDTH; r++) begin
        free_rank[i][r] = ((r == 0) || free_below[i][(r == 0) ? 1 : r]) && !free_below[i][r+1];
      end
      alloc[i] = 1'b0;
      alloc_entry[i] = '0;
    end
    wr_entry_idx = '0;
    for (int k = 0; k < WIDTH; k++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        alloc_slots[k][i] = iq.wr_valid[k] && free[i] && |(free_rank[i] & wr_rank[k]);
        alloc[i] = alloc[i] | (alloc_slots[k][i] && wr_ok[k]);
        alloc_entry[i] = alloc_entry[i] | (alloc_slots[k][i] ? iq.wr_entry[k] : '0);
        wr_entry_idx[k] = wr_entry_idx[k] | (alloc_slots[k][i] ? entry_t'(i) : '0);
      end
    end
  end

  // SELECT
  logic [PORTS-1:0][ENTRIES-1:0] req;
  logic [PORTS-1:0][ENTRIES-1:0] grant;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        req[p][i] = valid_q[i] && !issued_q[i] && port_q[i] == 2'(p) && ready[i] &&
            !killed[i] && !cancel_hit[i];
      end
    end
  end

  logic [ENTRIES-1:0][ENTRIES-1:0] older;

  kv_age_matrix #(
      .ENTRIES(ENTRIES),
      .WRITES (WIDTH)
  ) u_age (
      .clk  (clk),
      .rst_n(rst_n),
      .alloc(alloc_slots),
      .older(older)
  );

  for (genvar p = 0; p < PORTS; p++) begin : g_pick
    kv_age_pick #(
        .ENTRIES(ENTRIES)
    ) u_pick (
        .request(req[p]),
        .older  (older),
        .grant  (grant[p])
    );
  end

  // Granted entry fields, muxed by the one-hot grant
  logic    [PORTS-1:0]           granted;
  entry_t  [PORTS-1:0]           grant_idx;
  tid_t    [PORTS-1:0]           grant_tid;
  rob_id_t [PORTS-1:0]           grant_rob;
  shadow_t [PORTS-1:0]           grant_shadow;
  logic    [PORTS-1:0][1:0]      grant_reads;
  logic    [PORTS-1:0][SRCS-1:0] grant_src_valid;
  rclass_e [PORTS-1:0][SRCS-1:0] grant_src_class;
  ptag_t   [PORTS-1:0][SRCS-1:0] grant_src_tag;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      granted[p] = |grant[p];
      grant_idx[p] = '0;
      grant_tid[p] = '0;
      grant_rob[p] = '0;
      grant_shadow[p] = '0;
      grant_reads[p] = '0;
      grant_src_valid[p] = '0;
      grant_src_class[p] = {SRCS{RC_INT}};
      grant_src_tag[p] = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (grant[p][i]) begin
          grant_idx[p] = grant_idx[p] | entry_t'(i);
          grant_tid[p] = grant_tid[p] | tid_q[i];
          grant_rob[p] = grant_rob[p] | rob_q[i];
          grant_shadow[p] = grant_shadow[p] | entry_shadow[i];
          grant_reads[p] = grant_reads[p] | int_reads_q[i];
          grant_src_valid[p] = grant_src_valid[p] | src_valid_q[i];
          grant_src_class[p] = grant_src_class[p] | src_class_q[i];
          grant_src_tag[p] = grant_src_tag[p] | src_tag_q[i];
        end
      end
    end
  end

  // READ-PORT BUDGET
  // Two loads and a store with integer base and data need four reads. The
  // store gives way first, and port 5 gives way while the store has been
  // skipped, so neither side can starve. The reads of each pick are taken
  // as two flopped per-entry bits through an OR tree, and the budget is a
  // threshold on those six bits, so no adder follows the grant.
  logic             over_budget;
  logic             store_skipped_q;
  logic [PORTS-1:0] sel_ok;
  logic [PORTS-1:0] pick_one_read;
  logic [PORTS-1:0] pick_two_reads;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      logic [ENTRIES-1:0] one_read;
      logic [ENTRIES-1:0] two_reads;
      for (int i = 0; i < ENTRIES; i++) begin
        one_read[i] = |int_reads_q[i];
        two_reads[i] = int_reads_q[i][1];
      end
      pick_one_read[p] = |(grant[p] & one_read);
      pick_two_reads[p] = |(grant[p] & two_reads);
    end
    over_budget = ($countones({pick_one_read, pick_two_reads}) > INT_READS);
    sel_ok = granted;
    if (over_budget) begin
      if (store_skipped_q) begin
        sel_ok[1] = 1'b0;
      end else begin
        sel_ok[SEL_ST] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_skipped_q <= 1'b0;
    end else if (sel_ok[SEL_ST]) begin
      store_skipped_q <= 1'b0;
    end else if (granted[SEL_ST]) begin
      store_skipped_q <= 1'b1;
    end
  end

  // PAYLOAD
  payload_t [WIDTH-1:0] wr_payload;
  payload_t [PORTS-1:0] rd_payload;

  always_comb begin
    for (int k = 0; k < WIDTH; k++) begin
      wr_payload[k].uclass = iq.wr_entry[k].uclass;
      wr_payload[k].func = iq.wr_entry[k].func;
      wr_payload[k].imm = iq.wr_entry[k].imm;
      wr_payload[k].dst_valid = iq.wr_entry[k].dst_valid;
      wr_payload[k].dst_class = iq.wr_entry[k].dst_class;
      wr_payload[k].dst_tag = iq.wr_entry[k].dst_tag;
      wr_payload[k].ckpt_valid = iq.wr_entry[k].ckpt_valid;
      wr_payload[k].ckpt = iq.wr_entry[k].ckpt;
      wr_payload[k].lq_id = iq.wr_entry[k].lq_id;
      wr_payload[k].sq_id = iq.wr_entry[k].sq_id;
    end
  end

  kv_ram_mp #(
      .DEPTH(ENTRIES),
      .DATA_W(PAYLOAD_W),
      .WRITE_PORTS(WIDTH),
      .READ_PORTS(PORTS)
  ) u_payload (
      .clk(clk),
      .we(iq.wr_valid),
      .waddr(wr_entry_idx),
      .wdata(wr_payload),
      .raddr(grant_idx),
      .rdata(rd_payload)
  );

  // SELECTED MICRO-OPS
  sel_uop_t [PORTS-1:0] sel_uop;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      sel_uop[p] = '0;
      sel_uop[p].valid = sel_ok[p];
      sel_uop[p].tid = grant_tid[p];
      sel_uop[p].rob = grant_rob[p];
      sel_uop[p].uclass = rd_payload[p].uclass;
      sel_uop[p].func = rd_payload[p].func;
      sel_uop[p].imm = rd_payload[p].imm;
      sel_uop[p].src1_valid = grant_src_valid[p][0];
      sel_uop[p].src1_class = grant_src_class[p][0];
      sel_uop[p].src1_tag = grant_src_tag[p][0];
      sel_uop[p].src2_valid = grant_src_valid[p][1];
      sel_uop[p].src2_class = grant_src_class[p][1];
      sel_uop[p].src2_tag = grant_src_tag[p][1];
      sel_uop[p].src3_class = RC_INT;
      sel_uop[p].shadow = grant_shadow[p] & ~close_now;
      sel_uop[p].dst_valid = rd_payload[p].dst_valid;
      sel_uop[p].dst_class = rd_payload[p].dst_class;
      sel_uop[p].dst_tag = rd_payload[p].dst_tag;
      sel_uop[p].ckpt_valid = rd_payload[p].ckpt_valid;
      sel_uop[p].ckpt = rd_payload[p].ckpt;
      sel_uop[p].lq_id = rd_payload[p].lq_id;
      sel_uop[p].sq_id = rd_payload[p].sq_id;
    end
  end

  assign sel.uop = sel_uop;

  // REPLAY CONTROL
  logic       [1:0]   resolve_valid;
  entry_t     [1:0]   resolve_entry;
  ld_status_e [1:0]   resolve_status;

  kv_replay_ctrl #(
      .ENTRY_W(ENTRY_W)
  ) u_replay (
      .clk(clk),
      .rst_n(rst_n),
      .kill(flush.kill),
      .ld_valid(sel_ok[1:0]),
      .ld_uop(sel_uop[1:0]),
      .ld_entry(grant_idx[1:0]),
      .ld_status(wbus.ld_status),
      .wake_out(wake_out),
      .close_mask(close_now),
      .cancel_mask(cancel_now),
      .resolve_valid(resolve_valid),
      .resolve_entry(resolve_entry),
      .resolve_status(resolve_status),
      .replay_miss(perf.replay_miss),
      .replay_bank(perf.replay_bank)
  );

  assign close_mask = close_now;
  assign cancel_mask = cancel_now;

  // ENTRY UPDATE
  logic [ENTRIES-1:0] selected;
  logic [ENTRIES-1:0] resolved_free;
  logic [ENTRIES-1:0] resolved_retry;
  logic [ENTRIES-1:0] store_release;  // issued store that no live slot can reach

  always_comb begin
    selected = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (sel_ok[p]) begin
        selected = selected | grant[p];
      end
    end
    for (int i = 0; i < ENTRIES; i++) begin
      store_release[i] = port_q[i] == 2'(SEL_ST) && issued_q[i] && !cancel_hit[i] &&
          (entry_shadow[i] & ~close_now) == '0;
    end
    resolved_free = '0;
    resolved_retry = '0;
    for (int l = 0; l < 2; l++) begin
      if (resolve_valid[l]) begin
        if (resolve_status[l] == LD_BANK) begin
          resolved_retry[resolve_entry[l]] = 1'b1;
        end else begin
          resolved_free[resolve_entry[l]] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    valid_d = valid_q;
    issued_d = issued_q;
    port_d = port_q;
    tid_d = tid_q;
    rob_d = rob_q;
    int_reads_d = int_reads_q;
    src_valid_d = src_valid_q;
    src_class_d = src_class_q;
    src_tag_d = src_tag_q;
    src_ready_d = src_ready_q;
    src_shadow_d = src_shadow_q;

    for (int i = 0; i < ENTRIES; i++) begin
      // Held entry
      if (valid_q[i]) begin
        if (selected[i]) begin
          issued_d[i] = 1'b1;
        end
        if (resolved_retry[i]) begin
          issued_d[i] = 1'b0;
        end

        // A cancel takes back every source that carries a cancelled slot,
        // and an issued entry that depended on one goes back to waiting.
        if (cancel_hit[i]) begin
          issued_d[i] = 1'b0;
        end
        for (int s = 0; s < SRCS; s++) begin
          if ((src_shadow_q[i][s] & cancel_now) != '0) begin
            src_ready_d[i][s] = 1'b0;
            src_shadow_d[i][s] = '0;
          end else begin
            src_shadow_d[i][s] = src_shadow_q[i][s] & ~close_now;
          end
          // Producers drop wakeups that carry a cancelled slot, so no cancel
          // is needed behind the broadcast.
          for (int c = 0; c < NUM_WAKE; c++) begin
            if (wake.wake[c].valid && wake.wake[c].rclass == src_class_q[i][s] &&
                wake.wake[c].tag == src_tag_q[i][s]) begin
              src_ready_d[i][s] = 1'b1;
              src_shadow_d[i][s] = wake.wake[c].shadow & ~close_now;
            end
          end
        end

        // Removal
        if (store_release[i] || resolved_free[i] || killed[i]) begin
          valid_d[i] = 1'b0;
        end
      end

      // New entry
      if (alloc[i]) begin
        valid_d[i] = 1'b1;
        issued_d[i] = 1'b0;
        tid_d[i] = alloc_entry[i].tid;
        rob_d[i] = alloc_entry[i].rob;
        unique case (alloc_entry[i].port)
          4'(PORT_LD0): port_d[i] = 2'd0;
          4'(PORT_LD1): port_d[i] = 2'd1;
          default: port_d[i] = 2'(SEL_ST);
        endcase
        src_valid_d[i][0] = alloc_entry[i].src1_valid;
        src_class_d[i][0] = alloc_entry[i].src1_class;
        src_tag_d[i][0] = alloc_entry[i].src1_tag;
        src_ready_d[i][0] = alloc_entry[i].src1_ready;
        src_shadow_d[i][0] = alloc_entry[i].src1_shadow;
        src_valid_d[i][1] = alloc_entry[i].src2_valid;
        src_class_d[i][1] = alloc_entry[i].src2_class;
        src_tag_d[i][1] = alloc_entry[i].src2_tag;
        src_ready_d[i][1] = alloc_entry[i].src2_ready;
        src_shadow_d[i][1] = alloc_entry[i].src2_shadow;
        int_reads_d[i] = '0;
        for (int s = 0; s < SRCS; s++) begin
          if (src_valid_d[i][s] && src_class_d[i][s] == RC_INT) begin
            int_reads_d[i] = int_reads_d[i] + 1'b1;
          end
          if ((src_shadow_d[i][s] & cancel_now) != '0) begin
            src_ready_d[i][s] = 1'b0;
            src_shadow_d[i][s] = '0;
          end else begin
            src_shadow_d[i][s] = src_shadow_d[i][s] & ~close_now;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      issued_q <= '0;
    end else begin
      valid_q <= valid_d;
      issued_q <= issued_d;
    end
  end

  // Entry fields are read only while the entry is valid.
  always_ff @(posedge clk) begin
    port_q <= port_d;
    tid_q <= tid_d;
    rob_q <= rob_d;
    int_reads_q <= int_reads_d;
    src_valid_q <= src_valid_d;
    src_class_q <= src_class_d;
    src_tag_q <= src_tag_d;
    src_ready_q <= src_ready_d;
    src_shadow_q <= src_shadow_d;
  end

  // OCCUPANCY
  // Counts are registers moved by the events of the cycle: live writes of
  // the dispatch group, and leaves over the OR of kill, load resolution and
  // store release, so an entry that a kill and a release both reach leaves
  // once. Every event comes from flops through a few gates.
  typedef logic [IQ_COUNT_W-1:0] count_t;

  function automatic count_t count_ones(input logic [ENTRIES-1:0] bits);
    count_t sum;
    sum = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      sum = sum + count_t'(bits[i]);
    end
    return sum;
  endfunction

  function automatic count_t count_slots(input logic [WIDTH-1:0] bits);
    count_t sum;
    sum = '0;
    for (int k = 0; k < WIDTH; k++) begin
      sum = sum + count_t'(bits[k]);
    end
    return sum;
  endfunction

  count_t [NUM_THREADS-1:0]            occ_q;
  count_t                              free_count_q;
  count_t [1:0]                        port_occ_q;
  logic   [NUM_THREADS-1:0][ENTRIES-1:0] entry_of_thread;
  logic   [NUM_THREADS-1:0][WIDTH-1:0] write_of_thread;
  logic   [1:0][ENTRIES-1:0]           entry_of_port;
  logic   [1:0][WIDTH-1:0]             write_of_port;
  logic   [ENTRIES-1:0]                leave;

  always_comb begin
    leave = valid_q & (killed | resolved_free | store_release);
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        entry_of_thread[t][i] = (tid_q[i] == tid_t'(t));
      end
      for (int k = 0; k < WIDTH; k++) begin
        write_of_thread[t][k] = wr_ok[k] && (iq.wr_entry[k].tid == tid_t'(t));
      end
    end
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        entry_of_port[p][i] = (port_q[i] == 2'(p));
      end
    end
    for (int k = 0; k < WIDTH; k++) begin
      write_of_port[0][k] = wr_ok[k] && (iq.wr_entry[k].port == 4'(PORT_LD0));
      write_of_port[1][k] = wr_ok[k] && (iq.wr_entry[k].port == 4'(PORT_LD1));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occ_q <= '0;
      free_count_q <= count_t'(ENTRIES);
      port_occ_q <= '0;
    end else begin
      free_count_q <= free_count_q + count_ones(leave) - count_slots(wr_ok);
      for (int t = 0; t < NUM_THREADS; t++) begin
        occ_q[t] <= occ_q[t] + count_slots(write_of_thread[t]) -
            count_ones(leave & entry_of_thread[t]);
      end
      for (int p = 0; p < 2; p++) begin
        port_occ_q[p] <= port_occ_q[p] + count_slots(write_of_port[p]) -
            count_ones(leave & entry_of_port[p]);
      end
    end
  end

  assign iq.occ = occ_q;
  assign iq.free_count = free_count_q;
  assign iq.port_occ = port_occ_q;

endmodule
