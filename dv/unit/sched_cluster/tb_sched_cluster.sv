// Unit testbench of the scheduler cluster: dependents written around their producer's wakeup.
module tb_sched_cluster;
  import kv_pkg::*;

  localparam int WATCHDOG_CYCLES = 20000;
  localparam int LATE_DELAY = 12;  // load select to its late-bus return on a miss

  typedef enum int {
    PRODUCER_ALU,
    PRODUCER_LOAD_HIT,
    PRODUCER_LOAD_MISS
  } producer_e;

  // CLOCK, RESET AND WATCHDOG
  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   cases;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // DUT
  kv_cfg_if u_cfg_if ();
  kv_flush_if u_flush_if ();
  kv_ds_if u_ds_if ();
  kv_wb_if u_wb_if ();
  kv_iq_if u_iq_a_if ();
  kv_iq_if u_iq_b_if ();
  kv_iq_if u_iq_mem_if ();
  kv_iq_if u_iq_fp_if ();
  kv_bypass_if u_bypass_if ();
  kv_sel_if #(.PORTS(2)) u_sel_a_if ();
  kv_sel_if #(.PORTS(2)) u_sel_b_if ();
  kv_sel_if #(.PORTS(3)) u_sel_mem_if ();
  kv_sel_if #(.PORTS(2)) u_sel_fp_if ();
  kv_perf_if u_perf_if ();

  kv_sched_cluster u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(u_cfg_if.unit),
      .flush(u_flush_if.unit),
      .ds_in(u_ds_if.ds),
      .wbus(u_wb_if.unit),
      .iq_a(u_iq_a_if),
      .iq_b(u_iq_b_if),
      .iq_mem(u_iq_mem_if),
      .iq_fp(u_iq_fp_if),
      .bypass(u_bypass_if),
      .sel_a(u_sel_a_if.sched),
      .sel_b(u_sel_b_if.sched),
      .sel_mem(u_sel_mem_if.sched),
      .sel_fp(u_sel_fp_if.sched),
      .perf(u_perf_if.replay)
  );

  initial begin
    u_cfg_if.mode = MODE_SMT4;
    u_cfg_if.part = mode_partition(MODE_SMT4);
    u_cfg_if.active = mode_active(MODE_SMT4);
    u_cfg_if.policy = POLICY_RR;
    u_cfg_if.cap_int_reg = '1;
    u_cfg_if.cap_fp_reg = '1;
    u_cfg_if.cap_iq = '1;
    u_cfg_if.cap_ckpt = '1;
    u_cfg_if.drain = 1'b0;
    u_cfg_if.repartition = 1'b0;
    u_flush_if.restore_ckpt = '0;
    u_flush_if.ckpt = '0;
    u_flush_if.ckpt_free = '0;
    u_flush_if.ckpt_free_id = '0;
  end

  task automatic quiet_inputs();
    u_flush_if.kill = '0;
    u_ds_if.slot = '0;
    u_wb_if.wb = '0;
    u_wb_if.ld_status = '0;
    u_wb_if.st_done = '0;
    u_wb_if.order_viol = '0;
    u_wb_if.st_drained = '0;
    u_wb_if.miss_pending = '0;
  endtask

  task automatic do_reset();
    @(negedge clk);
    quiet_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // STIMULUS
  function automatic rn_slot_t make_slot(input uclass_e uclass, input int iq, input int rob,
                                         input int src_tag, input int dst_tag);
    rn_slot_t slot;
    slot = '0;
    slot.valid = 1'b1;
    slot.tid = '0;
    slot.rob = rob_id_t'(rob);
    slot.iq = 2'(iq);
    slot.uop.uclass = uclass;
    slot.uop.pc = 64'(rob * 4);
    if (src_tag >= 0) begin
      slot.uop.src1 = '{valid: 1'b1, rclass: RC_INT, areg: areg_t'(1)};
      slot.psrc1 = ptag_t'(src_tag);
    end
    slot.uop.dst = '{valid: 1'b1, rclass: RC_INT, areg: areg_t'(2)};
    slot.pdst = ptag_t'(dst_tag);
    return slot;
  endfunction

  // MODEL
  // Cycles in which the dependent must be selected, from the producer's
  // select S and the dependent's DS cycle D: an entry is selectable the
  // cycle after its write, a 1-cycle ALU wakes at S, a load speculatively
  // at S+3 with its slot acted on at S+5, and a late result wakes the cycle
  // after its bus.
  function automatic string cycle_text(input int at, input int select);
    return (at >= select) ? $sformatf(" S+%0d", at - select) : $sformatf(" S-%0d", select - at);
  endfunction

  function automatic string expected_selects(input producer_e producer, input int select,
                                             input int ds, input int late_bus);
    int first;
    int spec;
    string text;
    first = ds + 1;
    unique case (producer)
      PRODUCER_ALU: return cycle_text((first > select + 1) ? first : select + 1, select);
      PRODUCER_LOAD_HIT: return cycle_text((first > select + 4) ? first : select + 4, select);
      default: begin
        text = "";
        spec = select + 4;
        if (first <= spec) text = cycle_text(spec, select);
        return {text, cycle_text((first > late_bus + 2) ? first : late_bus + 2, select)};
      end
    endcase
  endfunction

  // ONE CASE
  // The producer enters DS at d0 alone in its queue and is selected at
  // d0 + 1. The dependent waits in queue A on the producer's destination.
  task automatic run_case(input producer_e producer, input int offset);
    int       d0;
    int       select;
    int       ds;
    int       late_bus;
    int       producer_select;
    int       last;
    string    seen;
    string    expected;
    rn_slot_t producer_slot;
    rn_slot_t consumer_slot;
    int       tag;

    do_reset();
    tag = 100 + cases;
    d0 = cycle + 2;
    select = d0 + 1;
    late_bus = select + LATE_DELAY;
    if (producer == PRODUCER_ALU) begin
      producer_slot = make_slot(UC_ALU, IQ_B, 1, -1, tag);
      ds = select + offset;
    end else begin
      producer_slot = make_slot(UC_LOAD, IQ_MEM, 1, -1, tag);
      ds = (producer == PRODUCER_LOAD_MISS && offset >= 8) ? late_bus + offset - 10
                                                             : select + 3 + offset;
    end
    consumer_slot = make_slot(UC_ALU, IQ_A, 2, tag, tag + 1);
    expected = expected_selects(producer, select, ds, late_bus);
    last = late_bus + 8;
    seen = "";
    producer_select = -1;

    while (cycle <= last) begin
      @(negedge clk);
      quiet_inputs();
      if (cycle == d0) u_ds_if.slot[0] = producer_slot;
      if (cycle == ds) u_ds_if.slot[1] = consumer_slot;
      if (producer != PRODUCER_ALU && cycle == select + 4) begin
        u_wb_if.ld_status[0] = '{
            valid: 1'b1,
            tid: '0,
            rob: producer_slot.rob,
            status: (producer == PRODUCER_LOAD_HIT) ? LD_HIT : LD_MISS
        };
      end
      if (producer == PRODUCER_LOAD_MISS && cycle == late_bus) begin
        u_wb_if.wb[WB_LATE_INT].valid = 1'b1;
        u_wb_if.wb[WB_LATE_INT].rob = producer_slot.rob;
        u_wb_if.wb[WB_LATE_INT].dst_valid = 1'b1;
        u_wb_if.wb[WB_LATE_INT].dst_class = RC_INT;
        u_wb_if.wb[WB_LATE_INT].dst_tag = ptag_t'(tag);
      end
      #1;
      for (int p = 0; p < 2; p++) begin
        if (u_sel_a_if.uop[p].valid && u_sel_a_if.uop[p].rob == consumer_slot.rob) begin
          seen = {seen, cycle_text(cycle, select)};
        end
        if (u_sel_b_if.uop[p].valid && u_sel_b_if.uop[p].rob == producer_slot.rob) begin
          producer_select = cycle;
        end
        if (u_sel_mem_if.uop[p].valid && u_sel_mem_if.uop[p].rob == producer_slot.rob
            && producer_select < 0) begin
          producer_select = cycle;
        end
      end
    end

    if (producer_select != select) begin
      $error("%s offset %0d: producer selected at %0d, model %0d", producer.name(), offset,
             producer_select, select);
      errors++;
    end
    if (seen != expected) begin
      $error("%s offset %0d (DS at %0d, producer select %0d): dependent selected at%s, model%s",
             producer.name(), offset, ds, select, seen, expected);
      errors++;
    end else begin
      $display("%s offset %0d: DS at%s, selected at%s", producer.name(), offset,
               cycle_text(ds, select), seen);
    end
    cases++;
  endtask

  // MAIN
  initial begin
    errors = 0;
    cases  = 0;
    cycle  = 0;
    rst_n  = 1'b0;
    quiet_inputs();

    // ALU producer: dependent in DS a cycle before the wakeup, in its cycle,
    // and one, two and three cycles after it
    for (int offset = -1; offset <= 3; offset++) run_case(PRODUCER_ALU, offset);

    // Load: dependent in DS around the speculative wakeup at S+3
    for (int offset = -1; offset <= 3; offset++) run_case(PRODUCER_LOAD_HIT, offset);
    for (int offset = -1; offset <= 3; offset++) run_case(PRODUCER_LOAD_MISS, offset);

    // Missed load: dependent in DS around the late bus (offset 10 is the bus cycle)
    for (int offset = 9; offset <= 13; offset++) run_case(PRODUCER_LOAD_MISS, offset);

    if (errors != 0) $fatal(1, "tb_sched_cluster: %0d errors in %0d cases", errors, cases);
    $display("TEST PASSED tb_sched_cluster");
    $finish;
  end

endmodule
