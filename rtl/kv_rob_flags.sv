// Entry flags of the reorder buffer and the window flags of the next cycle.
module kv_rob_flags
  import kv_pkg::*;
  import kv_rob_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic settle,
    input rob_part_t decode,
    input kill_t [NUM_THREADS-1:0] kill,
    kv_ds_if.ds ds_in,
    kv_wb_if.unit wbus,
    input logic [ROB_ENTRIES-1:0] fault_mark,
    input rob_id_t [NUM_THREADS-1:0] head_q,
    input rob_id_t [NUM_THREADS-1:0] tail_q,
    input rob_id_t [NUM_THREADS-1:0][AHEAD-1:0] win_q,
    input flags_t [NUM_THREADS-1:0][WIDTH-1:0] flag_q,
    input payload_t [NUM_THREADS-1:0][BANKS-1:0] view,
    output logic [WIDTH-1:0] ds_write,
    output take_t [NUM_THREADS-1:0] ds_count,
    output flags_t [NUM_THREADS-1:0][AHEAD-1:0] flag_next,
    output logic [NUM_THREADS-1:0][WIDTH:0] pending_next,  // exception in the event flops
    output logic [NUM_THREADS-1:0][WIDTH:0][XLEN-1:0] pc_next
);

  // ENTRY FLAGS
  logic [ROB_ENTRIES-1:0] done_q;
  logic [ROB_ENTRIES-1:0] fault_q;
  logic [ROB_ENTRIES-1:0] mispredict_q;
  logic [ROB_ENTRIES-1:0] viol_q;
  logic [ROB_ENTRIES-1:0] store_q;
  logic [ROB_ENTRIES-1:0] load_q;
  logic [ROB_ENTRIES-1:0] int_dst_q;
  logic [ROB_ENTRIES-1:0] fp_dst_q;

  // DISPATCH WRITES
  logic [WIDTH-1:0] ds_done;
  logic [WIDTH-1:0] ds_fault;
  logic [WIDTH-1:0] ds_store;
  logic [WIDTH-1:0] ds_load;
  logic [WIDTH-1:0] ds_int_dst;
  logic [WIDTH-1:0] ds_fp_dst;

  always_comb begin
    ds_count = '0;
    for (int i = 0; i < WIDTH; i++) begin
      logic plain;
      plain = !ds_in.slot[i].uop.exc_valid;
      ds_write[i] = ds_in.slot[i].valid && !kill[ds_in.slot[i].tid].valid;
      ds_done[i] = ds_in.slot[i].uop.exc_valid || ds_in.slot[i].uop.uclass == UC_NONE;
      ds_fault[i] = ds_in.slot[i].uop.exc_valid;
      ds_store[i] = plain && ds_in.slot[i].uop.uclass == UC_STORE;
      ds_load[i] = plain && ds_in.slot[i].uop.uclass == UC_LOAD;
      ds_int_dst[i] = ds_in.slot[i].uop.dst.valid && ds_in.slot[i].uop.dst.rclass == RC_INT;
      ds_fp_dst[i] = ds_in.slot[i].uop.dst.valid && ds_in.slot[i].uop.dst.rclass == RC_FP;
      if (ds_write[i]) begin
        ds_count[ds_in.slot[i].tid] = ds_count[ds_in.slot[i].tid] + take_t'(1);
      end
    end
  end

  // COMPLETIONS
  logic [ROB_ENTRIES-1:0] done_set;
  logic [ROB_ENTRIES-1:0] mispredict_set;
  logic [ROB_ENTRIES-1:0] viol_set;

  always_comb begin
    done_set = fault_mark;
    mispredict_set = '0;
    viol_set = '0;
    for (int b = 0; b < NUM_WB; b++) begin
      if (wbus.wb[b].valid && !wbus.wb[b].exc_valid) begin
        done_set[wbus.wb[b].rob[ROB_IDX_W-1:0]] = 1'b1;
      end
    end
    if (wbus.st_done.valid && !wbus.st_done.exc_valid) begin
      done_set[wbus.st_done.rob[ROB_IDX_W-1:0]] = 1'b1;
    end
    for (int b = 0; b < NUM_WB; b++) begin
      if ((b == WB_P0 || b == WB_P2) && wbus.wb[b].valid && wbus.wb[b].br_valid && wbus.wb[b].br_mispredict) begin
        mispredict_set[wbus.wb[b].rob[ROB_IDX_W-1:0]] = 1'b1;
      end
    end
    if (wbus.order_viol.valid) begin
      viol_set[wbus.order_viol.rob[ROB_IDX_W-1:0]] = 1'b1;
    end
  end

  // Entries killed in this cycle may still be marked here. They lie past the
  // new tail, and dispatch rewrites every flag before they are used again.
  // The class flags repeat payload fields, so the commit counts need no
  // payload read.
  always_ff @(posedge clk) begin
    for (int i = 0; i < WIDTH; i++) begin
      if (ds_write[i]) begin
        load_q[ds_in.slot[i].rob[ROB_IDX_W-1:0]] <= ds_load[i];
        int_dst_q[ds_in.slot[i].rob[ROB_IDX_W-1:0]] <= ds_int_dst[i];
        fp_dst_q[ds_in.slot[i].rob[ROB_IDX_W-1:0]] <= ds_fp_dst[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= '0;
      fault_q <= '0;
      mispredict_q <= '0;
      viol_q <= '0;
      store_q <= '0;
    end else begin
      done_q <= done_q | done_set;
      fault_q <= fault_q | fault_mark;
      mispredict_q <= mispredict_q | mispredict_set;
      viol_q <= viol_q | viol_set;
      for (int i = 0; i < WIDTH; i++) begin
        if (ds_write[i]) begin
          done_q[ds_in.slot[i].rob[ROB_IDX_W-1:0]] <= ds_done[i];
          fault_q[ds_in.slot[i].rob[ROB_IDX_W-1:0]] <= ds_fault[i];
          mispredict_q[ds_in.slot[i].rob[ROB_IDX_W-1:0]] <= 1'b0;
          viol_q[ds_in.slot[i].rob[ROB_IDX_W-1:0]] <= 1'b0;
          store_q[ds_in.slot[i].rob[ROB_IDX_W-1:0]] <= ds_store[i];
        end
      end
    end
  end

  // WINDOW FLAGS AFTER THIS CYCLE
  // The entries are named by the window id registers, so no adder lies in
  // front of the compares. A dispatch write replaces every flag of its
  // entry, as it does in the entry flags. An entry stays valid when it is
  // before the tail and not past the kill point, or becomes valid when
  // dispatch writes it. Deciding it so keeps the dispatch count and the tail
  // adder off the take. Nothing is valid while the partition settles, when
  // the window ids may be stale. A mispredicted branch can commit before its
  // kill arrives, so a kill of the entry just before the head empties the
  // thread.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_id_t tail_id;
      rob_id_t before_head;
      logic    before_tail;
      logic    cut;
      tail_id = {tail_q[t][ROB_IDX_W], decode.base[t] | tail_q[t][ROB_IDX_W-1:0]};
      before_head = id_ahead(head_q[t], decode.back, decode.mask, decode.size, decode.base[t]);
      before_tail = 1'b1;
      cut = kill[t].valid && (kill[t].all || kill[t].rob == before_head);
      for (int j = 0; j < AHEAD; j++) begin
        rob_idx_t            idx;
        flags_t              flags;
        logic                pending;
        logic                written;
        logic     [XLEN-1:0] pc;
        idx = win_q[t][j][ROB_IDX_W-1:0];
        if (j < WIDTH) begin
          flags = flag_q[t][j];
        end else begin
          flags.valid = 1'b0;
          flags.done = done_q[idx];
          flags.fault = fault_q[idx];
          flags.viol = viol_q[idx];
          flags.mispredict = mispredict_q[idx];
          flags.store = store_q[idx];
          flags.load = load_q[idx];
          flags.int_dst = int_dst_q[idx];
          flags.fp_dst = fp_dst_q[idx];
        end
        flags.done = flags.done | fault_mark[idx];
        flags.fault = flags.fault | fault_mark[idx];

        // completions
        pending = 1'b0;
        for (int b = 0; b < NUM_WB; b++) begin
          if (wbus.wb[b].valid && wbus.wb[b].rob[ROB_IDX_W-1:0] == idx) begin
            if (!wbus.wb[b].exc_valid) begin
              flags.done = 1'b1;
            end
            if ((b == WB_P0 || b == WB_P2) && wbus.wb[b].br_valid && wbus.wb[b].br_mispredict) begin
              flags.mispredict = 1'b1;
            end
          end
          if (wbus.wb[b].valid && wbus.wb[b].exc_valid && wbus.wb[b].rob == win_q[t][j]) begin
            pending = 1'b1;
          end
        end
        if (wbus.st_done.valid && wbus.st_done.rob[ROB_IDX_W-1:0] == idx && !wbus.st_done.exc_valid) begin
          flags.done = 1'b1;
        end
        if (wbus.st_done.valid && wbus.st_done.exc_valid && wbus.st_done.rob == win_q[t][j]) begin
          pending = 1'b1;
        end
        if (wbus.order_viol.valid && wbus.order_viol.rob[ROB_IDX_W-1:0] == idx) begin
          flags.viol = 1'b1;
        end

        // dispatch writes
        pc = view[t][j%BANKS].pc;
        written = 1'b0;
        for (int i = 0; i < WIDTH; i++) begin
          if (ds_write[i] && ds_in.slot[i].tid == tid_t'(t) && ds_in.slot[i].rob == win_q[t][j]) begin
            written = 1'b1;
          end
          if (ds_write[i] && ds_in.slot[i].rob[ROB_IDX_W-1:0] == idx) begin
            flags.done = ds_done[i];
            flags.fault = ds_fault[i];
            flags.viol = 1'b0;
            flags.mispredict = 1'b0;
            flags.store = ds_store[i];
            flags.load = ds_load[i];
            flags.int_dst = ds_int_dst[i];
            flags.fp_dst = ds_fp_dst[i];
            pc = ds_in.slot[i].uop.pc;
          end
        end

        before_tail = before_tail && win_q[t][j] != tail_id;
        flags.valid = !settle && ((before_tail && !cut) || written);
        cut = cut || (kill[t].valid && win_q[t][j] == kill[t].rob);
        flag_next[t][j] = flags;
        if (j <= WIDTH) begin
          pending_next[t][j] = pending;
          pc_next[t][j] = pc;
        end
      end
    end
  end

endmodule
