// Assertions bound to the queue write port.
module kv_sched_write_chk
  import kv_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic      [    NUM_IQS-1:0][     WIDTH-1:0] write,
    input iq_entry_t [    NUM_IQS-1:0][     WIDTH-1:0] entry,
    input logic      [    NUM_IQS-1:0][IQ_COUNT_W-1:0] free_count,
    input kill_t     [NUM_THREADS-1:0]                 kill,
    input rn_slot_t  [      WIDTH-1:0]                 ds_slot,
    input logic      [      WIDTH-1:0]                 writes_dst,
    input logic      [  INT_PREGS-1:0]                 int_ready_q,
    input logic      [   FP_PREGS-1:0]                 fp_ready_q,
    input wakeup_t   [   NUM_WAKE-1:0]                 prev_data_q,
    input shadow_t                                     close_mask
);

  // READY TABLE
  // A new destination is not ready in the cycle after its DS, whatever the
  // held wakeups of its DS cycle named.
  for (genvar s = 0; s < WIDTH; s++) begin : g_new_dst
    a_new_dst :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 $past(
        writes_dst[s]
    ) |-> !(($past(
        ds_slot[s].uop.dst.rclass
    ) == RC_INT) ? int_ready_q[$past(
        ds_slot[s].pdst
    )] : fp_ready_q[$past(
        ds_slot[s].pdst
    )]))
    else $error("queue write: slot %0d destination ready after its DS", s);

    a_killed_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
      kill[ds_slot[s].tid].valid |-> !(write[IQ_A][s] || write[IQ_B][s] || write[IQ_MEM][s]
                                       || write[IQ_FP][s]))
    else $error("queue write: slot %0d of a killed thread written", s);
  end

  // A held wakeup keeps no bit of the close of its bus cycle
  for (genvar w = 0; w < NUM_WAKE; w++) begin : g_held
    a_held_close :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 (prev_data_q[w].shadow & $past(
        close_mask
    )) == '0)
    else $error("queue write: held wakeup %0d keeps a closed slot", w);
  end

  // QUEUE WRITES
  for (genvar q = 0; q < NUM_IQS; q++) begin : g_queue
    a_queue_room :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        write[q]
    ) <= int'(free_count[q]))
    else $error("queue write: queue %0d written beyond its free entries", q);
  end

  // Every written entry sits in a queue with a port that takes it
  for (genvar s = 0; s < WIDTH; s++) begin : g_slot
    a_port :
    assert property (@(posedge clk) disable iff (!rst_n)
      write[IQ_A][s] |-> entry[IQ_A][s].port inside {4'(PORT_ALU0), 4'(PORT_MUL)}
        && (entry[IQ_A][s].uclass != UC_DIV) && !(entry[IQ_A][s].uclass inside {UC_MUL, UC_I2F}
                                             && entry[IQ_A][s].port != 4'(PORT_MUL)))
    else $error("queue write: slot %0d bad binding in queue A", s);

    a_port_b :
    assert property (@(posedge clk) disable iff (!rst_n)
      write[IQ_B][s] |-> entry[IQ_B][s].port inside {4'(PORT_ALU2), 4'(PORT_DIV)}
        && !(entry[IQ_B][s].uclass inside {UC_MUL, UC_I2F})
        && !(entry[IQ_B][s].uclass == UC_DIV && entry[IQ_B][s].port != 4'(PORT_DIV)))
    else $error("queue write: slot %0d bad binding in queue B", s);

    a_port_mem :
    assert property (@(posedge clk) disable iff (!rst_n)
      write[IQ_MEM][s] |-> (entry[IQ_MEM][s].uclass == UC_LOAD
                            && entry[IQ_MEM][s].port inside {4'(PORT_LD0), 4'(PORT_LD1)})
        || (entry[IQ_MEM][s].uclass == UC_STORE && entry[IQ_MEM][s].port == 4'(PORT_ST)))
    else $error("queue write: slot %0d bad binding in the memory queue", s);

    a_port_fp :
    assert property (@(posedge clk) disable iff (!rst_n)
      write[IQ_FP][s] |-> entry[IQ_FP][s].uclass inside {UC_FP, UC_FDIV}
        && entry[IQ_FP][s].port inside {4'(PORT_FP0), 4'(PORT_FP1)})
    else $error("queue write: slot %0d bad binding in the FP queue", s);

    a_one_queue :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        {write[IQ_FP][s], write[IQ_MEM][s], write[IQ_B][s], write[IQ_A][s]}
    ) <= 1)
    else $error("queue write: slot %0d written to two queues", s);
  end

endmodule

bind kv_sched_write kv_sched_write_chk u_sched_write_chk (
    .clk(clk),
    .rst_n(rst_n),
    .write(write),
    .entry(queue_entry),
    .free_count({iq_fp.free_count, iq_mem.free_count, iq_b.free_count, iq_a.free_count}),
    .kill(flush.kill),
    .ds_slot(ds_in.slot),
    .writes_dst(writes_dst),
    .int_ready_q(int_ready_q),
    .fp_ready_q(fp_ready_q),
    .prev_data_q(prev_data_q),
    .close_mask(wake.close_mask)
);
