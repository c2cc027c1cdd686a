// Queue write port: ready table, source readiness and port binding of the DS group.
module kv_sched_write
  import kv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kv_flush_if.unit flush,
    kv_ds_if.ds ds_in,
    kv_wake_if.sink wake,
    kv_iq_if.ds iq_a,
    kv_iq_if.ds iq_b,
    kv_iq_if.ds iq_mem,
    kv_iq_if.ds iq_fp
);

  localparam int unsigned INT_IDX_W = $clog2(INT_PREGS);
  localparam int unsigned FP_IDX_W = $clog2(FP_PREGS);

  typedef logic [3:0] port_t;

  // SLOTS OF THIS CYCLE
  logic [WIDTH-1:0] live;  // valid and its thread not killed
  logic [WIDTH-1:0] enters;  // takes a queue entry
  logic [WIDTH-1:0] writes_dst;

  always_comb begin
    for (int s = 0; s < WIDTH; s++) begin
      live[s] = ds_in.slot[s].valid && !flush.kill[ds_in.slot[s].tid].valid;
      enters[s] = live[s] && !ds_in.slot[s].uop.exc_valid
                  && (ds_in.slot[s].uop.uclass inside {UC_ALU, UC_BR, UC_MUL, UC_DIV, UC_I2F,
                                                       UC_LOAD, UC_STORE, UC_FP, UC_FDIV});
      writes_dst[s] = enters[s] && ds_in.slot[s].uop.dst.valid;
    end
  end

  // WAKEUPS OF THE LAST CYCLE
  // Held with that cycle's close and cancel applied. A held wakeup that this
  // cycle's cancel reaches still replaces the table's state, as a source
  // woken in the queue would be, and leaves the register not ready.
  logic    [NUM_WAKE-1:0] prev_valid_q;
  wakeup_t [NUM_WAKE-1:0] prev_data_q;
  shadow_t [NUM_WAKE-1:0] prev_shadow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_valid_q <= '0;
    end else begin
      for (int w = 0; w < NUM_WAKE; w++) begin
        prev_valid_q[w] <= wake.wake[w].valid && ((wake.wake[w].shadow & wake.cancel_mask) == '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < NUM_WAKE; w++) begin
      prev_data_q[w] <= wake.wake[w];
      prev_data_q[w].shadow <= wake.wake[w].shadow & ~wake.close_mask;
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WAKE; w++) begin
      prev_shadow[w] = prev_data_q[w].shadow;
    end
  end

  function automatic logic [NUM_WAKE-1:0] wake_match(input rclass_e rclass, input ptag_t tag,
                                                     input wakeup_t [NUM_WAKE-1:0] bus,
                                                     input logic [NUM_WAKE-1:0] valid);
    logic [NUM_WAKE-1:0] match;
    for (int w = 0; w < NUM_WAKE; w++) begin
      match[w] = valid[w] && (bus[w].rclass == rclass) && (bus[w].tag == tag);
    end
    return match;
  endfunction

  function automatic shadow_t wake_shadow(input logic [NUM_WAKE-1:0] match,
                                          input shadow_t [NUM_WAKE-1:0] mask);
    shadow_t shadow;
    shadow = '0;
    for (int w = 0; w < NUM_WAKE; w++) begin
      if (match[w]) shadow |= mask[w];
    end
    return shadow;
  endfunction

  // READY TABLE
  // The table takes the held wakeups, so it lags the buses by one cycle and
  // the write port compares against both buses of that gap.
  logic    [INT_PREGS-1:0] int_ready_q;
  shadow_t [INT_PREGS-1:0] int_shadow_q;
  logic    [ FP_PREGS-1:0] fp_ready_q;
  shadow_t [ FP_PREGS-1:0] fp_shadow_q;
  logic    [INT_PREGS-1:0] int_ready_d;
  shadow_t [INT_PREGS-1:0] int_shadow_d;
  logic    [ FP_PREGS-1:0] fp_ready_d;
  shadow_t [ FP_PREGS-1:0] fp_shadow_d;

  always_comb begin
    for (int p = 0; p < INT_PREGS; p++) begin
      logic    [NUM_WAKE-1:0] match;
      shadow_t                shadow;
      int_ready_d[p] = int_ready_q[p] && ((int_shadow_q[p] & wake.cancel_mask) == '0);
      int_shadow_d[p] = int_ready_d[p] ? (int_shadow_q[p] & ~wake.close_mask) : '0;
      match = wake_match(RC_INT, ptag_t'(p), prev_data_q, prev_valid_q);
      shadow = wake_shadow(match, prev_shadow);
      if (match != '0) begin
        int_ready_d[p]  = (shadow & wake.cancel_mask) == '0;
        int_shadow_d[p] = int_ready_d[p] ? (shadow & ~wake.close_mask) : '0;
      end
    end
    for (int p = 0; p < FP_PREGS; p++) begin
      logic    [NUM_WAKE-1:0] match;
      shadow_t                shadow;
      fp_ready_d[p] = fp_ready_q[p] && ((fp_shadow_q[p] & wake.cancel_mask) == '0);
      fp_shadow_d[p] = fp_ready_d[p] ? (fp_shadow_q[p] & ~wake.close_mask) : '0;
      match = wake_match(RC_FP, ptag_t'(p), prev_data_q, prev_valid_q);
      shadow = wake_shadow(match, prev_shadow);
      if (match != '0) begin
        fp_ready_d[p]  = (shadow & wake.cancel_mask) == '0;
        fp_shadow_d[p] = fp_ready_d[p] ? (shadow & ~wake.close_mask) : '0;
      end
    end

    // New destinations wait for their producer
    for (int s = 0; s < WIDTH; s++) begin
      if (writes_dst[s]) begin
        if (ds_in.slot[s].uop.dst.rclass == RC_INT) begin
          int_ready_d[INT_IDX_W'(ds_in.slot[s].pdst)]  = 1'b0;
          int_shadow_d[INT_IDX_W'(ds_in.slot[s].pdst)] = '0;
        end else begin
          fp_ready_d[FP_IDX_W'(ds_in.slot[s].pdst)]  = 1'b0;
          fp_shadow_d[FP_IDX_W'(ds_in.slot[s].pdst)] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_ready_q  <= '1;
      int_shadow_q <= '0;
      fp_ready_q   <= '1;
      fp_shadow_q  <= '0;
    end else begin
      int_ready_q  <= int_ready_d;
      int_shadow_q <= int_shadow_d;
      fp_ready_q   <= fp_ready_d;
      fp_shadow_q  <= fp_shadow_d;
    end
  end

  // SOURCE READINESS
  // The tables are read through views padded to a power of two, so a tag past
  // the last register reads not ready in the netlist as in simulation.
  localparam int unsigned INT_VIEW = 2 ** INT_IDX_W;
  localparam int unsigned FP_VIEW = 2 ** FP_IDX_W;

  typedef logic [INT_VIEW-1:0] int_ready_view_t;
  typedef shadow_t [INT_VIEW-1:0] int_shadow_view_t;
  typedef logic [FP_VIEW-1:0] fp_ready_view_t;
  typedef shadow_t [FP_VIEW-1:0] fp_shadow_view_t;

  int_ready_view_t  int_ready_view;
  int_shadow_view_t int_shadow_view;
  fp_ready_view_t   fp_ready_view;
  fp_shadow_view_t  fp_shadow_view;

  assign int_ready_view  = int_ready_view_t'(int_ready_q);
  assign int_shadow_view = int_shadow_view_t'(int_shadow_q);
  assign fp_ready_view   = fp_ready_view_t'(fp_ready_q);
  assign fp_shadow_view  = fp_shadow_view_t'(fp_shadow_q);

  // {ready, shadow} of one source of slot, seen at DS
  // The buses of this cycle are left to the queue, which compares the
  // written sources with them as it compares its resident ones, so no
  // wakeup of the cycle passes through this port. The held wakeups and the
  // table come from flops. Every mask that leaves is stripped of the
  // cancel, which it can no longer hold.
  // verilator lint_off UNUSEDSIGNAL
  // The architectural name of the source is not needed once it is renamed.
  function automatic logic [SHADOW_SLOTS:0] source_state(input areg_ref_t src, input ptag_t tag,
                                                         input int unsigned slot);
    // verilator lint_on UNUSEDSIGNAL
    logic    [NUM_WAKE-1:0] prev_match;
    logic                   table_ready;
    shadow_t                table_shadow;
    logic                   ready;
    shadow_t                shadow;
    if (!src.valid) return {1'b1, shadow_t'(0)};
    for (int older = 0; older < WIDTH; older++) begin
      if ((older < slot) && writes_dst[older] && (ds_in.slot[older].uop.dst.rclass == src.rclass)
          && (ds_in.slot[older].pdst == tag)) begin
        return '0;
      end
    end
    if (src.rclass == RC_INT) begin
      table_ready  = int_ready_view[INT_IDX_W'(tag)];
      table_shadow = int_shadow_view[INT_IDX_W'(tag)];
    end else begin
      table_ready  = fp_ready_view[FP_IDX_W'(tag)];
      table_shadow = fp_shadow_view[FP_IDX_W'(tag)];
    end
    prev_match = wake_match(src.rclass, tag, prev_data_q, prev_valid_q);
    if (prev_match != '0) begin
      shadow = wake_shadow(prev_match, prev_shadow);
      ready  = (shadow & wake.cancel_mask) == '0;
    end else begin
      shadow = table_shadow;
      ready  = table_ready && ((table_shadow & wake.cancel_mask) == '0);
    end
    shadow = ready ? (shadow & ~wake.close_mask & ~wake.cancel_mask) : '0;
    return {ready, shadow};
  endfunction

  // PORT BINDING
  // A branch or three-source FP micro-op takes the first port of its pair,
  // and a multiply, integer to FP move, divide or FP divide the second. The
  // others (ALU, load, two-source FP) alternate between the two ports in
  // slot order, starting at the port with fewer bound entries in the
  // registered counts, ties to the first. Each queue decides from its own
  // counts and slots only, and the fixed bindings of a group reach the
  // counts, and so the next group's start, through the count registers.
  logic [NUM_IQS-1:0]            start_second;
  logic [NUM_IQS-1:0][WIDTH-1:0] alternates;
  logic [NUM_IQS-1:0][WIDTH-1:0] second;

  always_comb begin
    start_second[IQ_A]   = iq_a.port_occ[1] < iq_a.port_occ[0];
    start_second[IQ_B]   = iq_b.port_occ[1] < iq_b.port_occ[0];
    start_second[IQ_MEM] = iq_mem.port_occ[1] < iq_mem.port_occ[0];
    start_second[IQ_FP]  = iq_fp.port_occ[1] < iq_fp.port_occ[0];
    for (int q = 0; q < NUM_IQS; q++) begin
      for (int s = 0; s < WIDTH; s++) begin
        alternates[q][s] = enters[s] && (ds_in.slot[s].iq == 2'(q))
            && ((ds_in.slot[s].uop.uclass inside {UC_ALU, UC_LOAD})
                || ((ds_in.slot[s].uop.uclass == UC_FP) && !ds_in.slot[s].uop.src3.valid));
      end
    end
    for (int q = 0; q < NUM_IQS; q++) begin
      for (int s = 0; s < WIDTH; s++) begin
        logic turn;
        turn = start_second[q];
        for (int t = 0; t < s; t++) begin
          turn = turn ^ alternates[q][t];
        end
        unique case (ds_in.slot[s].uop.uclass)
          UC_MUL, UC_I2F, UC_DIV, UC_FDIV: second[q][s] = 1'b1;
          UC_ALU, UC_LOAD: second[q][s] = turn;
          UC_FP: second[q][s] = turn && !ds_in.slot[s].uop.src3.valid;
          default: second[q][s] = 1'b0;
        endcase
      end
    end
  end

  // Bound port of each slot as each queue sees it
  port_t [NUM_IQS-1:0][WIDTH-1:0] port;

  always_comb begin
    for (int s = 0; s < WIDTH; s++) begin
      port[IQ_A][s] = second[IQ_A][s] ? port_t'(PORT_MUL) : port_t'(PORT_ALU0);
      port[IQ_B][s] = second[IQ_B][s] ? port_t'(PORT_DIV) : port_t'(PORT_ALU2);
      if (ds_in.slot[s].uop.uclass == UC_STORE) port[IQ_MEM][s] = port_t'(PORT_ST);
      else port[IQ_MEM][s] = second[IQ_MEM][s] ? port_t'(PORT_LD1) : port_t'(PORT_LD0);
      port[IQ_FP][s] = second[IQ_FP][s] ? port_t'(PORT_FP1) : port_t'(PORT_FP0);
    end
  end

  // QUEUE WRITES
  iq_entry_t [  WIDTH-1:0]            entry;
  logic      [NUM_IQS-1:0][WIDTH-1:0] write;

  always_comb begin
    write = '0;

    for (int s = 0; s < WIDTH; s++) begin
      // verilator lint_off UNUSEDSIGNAL
      // The slot's valid and old mapping are not needed to build its entry.
      rn_slot_t                  slot;
      // verilator lint_on UNUSEDSIGNAL
      logic     [SHADOW_SLOTS:0] state1;
      logic     [SHADOW_SLOTS:0] state2;
      logic     [SHADOW_SLOTS:0] state3;
      slot = ds_in.slot[s];
      entry[s] = '0;  // port set per queue below

      if (enters[s]) begin
        write[slot.iq][s] = 1'b1;
      end

      state1 = source_state(slot.uop.src1, slot.psrc1, s);
      state2 = source_state(slot.uop.src2, slot.psrc2, s);
      state3 = source_state(slot.uop.src3, slot.psrc3, s);

      entry[s].tid = slot.tid;
      entry[s].rob = slot.rob;
      entry[s].uclass = slot.uop.uclass;
      entry[s].func = slot.uop.func;
      entry[s].imm = slot.uop.imm;
      entry[s].pc = slot.uop.pc;
      entry[s].fe_tag = slot.uop.fe_tag;
      entry[s].src1_valid = slot.uop.src1.valid;
      entry[s].src1_class = slot.uop.src1.rclass;
      entry[s].src1_tag = slot.psrc1;
      entry[s].src1_ready = state1[SHADOW_SLOTS];
      entry[s].src1_shadow = state1[SHADOW_SLOTS-1:0];
      entry[s].src2_valid = slot.uop.src2.valid;
      entry[s].src2_class = slot.uop.src2.rclass;
      entry[s].src2_tag = slot.psrc2;
      entry[s].src2_ready = state2[SHADOW_SLOTS];
      entry[s].src2_shadow = state2[SHADOW_SLOTS-1:0];
      entry[s].src3_valid = slot.uop.src3.valid;
      entry[s].src3_class = slot.uop.src3.rclass;
      entry[s].src3_tag = slot.psrc3;
      entry[s].src3_ready = state3[SHADOW_SLOTS];
      entry[s].src3_shadow = state3[SHADOW_SLOTS-1:0];
      entry[s].dst_valid = slot.uop.dst.valid;
      entry[s].dst_class = slot.uop.dst.rclass;
      entry[s].dst_tag = slot.pdst;
      entry[s].ckpt_valid = slot.ckpt_valid;
      entry[s].ckpt = slot.ckpt;
      entry[s].lq_id = slot.lq_id;
      entry[s].sq_id = slot.sq_id;
    end
  end

  assign iq_a.wr_valid   = write[IQ_A];
  assign iq_b.wr_valid   = write[IQ_B];
  assign iq_mem.wr_valid = write[IQ_MEM];
  assign iq_fp.wr_valid  = write[IQ_FP];
  // Each queue gets the group with its own port field, so no queue's
  // binding reaches another queue's counts.
  iq_entry_t [NUM_IQS-1:0][WIDTH-1:0] queue_entry;

  always_comb begin
    for (int q = 0; q < NUM_IQS; q++) begin
      queue_entry[q] = entry;
      for (int s = 0; s < WIDTH; s++) begin
        queue_entry[q][s].port = port[q][s];
      end
    end
  end

  assign iq_a.wr_entry   = queue_entry[IQ_A];
  assign iq_b.wr_entry   = queue_entry[IQ_B];
  assign iq_mem.wr_entry = queue_entry[IQ_MEM];
  assign iq_fp.wr_entry  = queue_entry[IQ_FP];

endmodule
