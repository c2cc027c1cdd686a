`timescale 1ns / 1ps

module tb_xstart;
  import kv_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned RUN_CYCLES = 32;
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_POLICY = 12'h00C;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4B56_0100;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.389 clk = ~clk;

  // ENGINE PORTS
  `include "../tb/tb_engine_ports.svh"

  // CONTROL OUTPUTS
  // Data fields may stay unknown while their valid is low, so only the
  // control outputs are checked.
  int unsigned errors;

  function automatic bit control_known();
    bit known;
    known = !$isunknown(fe_take) && !$isunknown(pready) && !$isunknown(pslverr);
    for (int t = 0; t < NUM_THREADS; t++) begin
      known &= !$isunknown(fe_redirect[t].valid);
      known &= !$isunknown(kill[t].valid);
      known &= !$isunknown(trap[t].valid);
    end
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      known &= !$isunknown(iss[p].valid);
    end
    for (int i = 0; i < WIDTH; i++) begin
      known &= !$isunknown(cm[i].valid);
    end
    for (int i = 0; i < NUM_STORE_RELEASE; i++) begin
      known &= !$isunknown(st_release[i].valid);
    end
    return known;
  endfunction

  task automatic check_cycle(input string phase, input int unsigned cycle);
    if (!control_known()) begin
      errors++;
      $error("%s cycle %0d: control output unknown (fe_take %b, iss0 %b, kill0 %b, cm0 %b, pready %b, pslverr %b)",
             phase, cycle, fe_take, iss[0].valid, kill[0].valid, cm[0].valid, pready, pslverr);
    end
  endtask

  // IDLE INPUTS
  initial begin
    fe_uop = '0;
    fe_count = '0;
    wb = '0;
    ld_status = '0;
    st_done = '0;
    order_viol = '0;
    st_drained = '0;
    miss_pending = '0;
    trap_vector = '0;
    irq = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
  end

  // SEQUENCE
  // Every flop starts unknown. The first reset edge clears the control
  // state, so the outputs are checked from the second reset cycle on.
  initial begin
    errors = 0;
    for (int c = 0; c < RESET_CYCLES; c++) begin
      @(negedge clk);
      if (c >= 1) check_cycle("reset", c);
    end
    rst_n = 1'b1;

    // APB read of the ID register in the first cycle after reset. The
    // response is registered and held for the access phase only, so each
    // check samples just before the edge that ends that phase.
    psel = 1'b1;
    paddr = REG_ID;
    @(negedge clk);
    check_cycle("setup", 0);
    penable = 1'b1;
    #1.2;
    if (pready !== 1'b1 || pslverr !== 1'b0 || prdata !== ID_VALUE) begin
      errors++;
      $error("ID read after reset: pready %b pslverr %b prdata %h", pready, pslverr, prdata);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    // APB write of the policy register, read back
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = REG_POLICY;
    pwdata = 32'(POLICY_ICOUNT);
    @(negedge clk);
    penable = 1'b1;
    #1.2;
    if (pready !== 1'b1 || pslverr !== 1'b0) begin
      errors++;
      $error("policy write after reset: pready %b pslverr %b", pready, pslverr);
    end
    @(negedge clk);
    pwrite = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    #1.2;
    if (pready !== 1'b1 || pslverr !== 1'b0 || prdata[1:0] !== 2'(POLICY_ICOUNT)) begin
      errors++;
      $error("policy read: pready %b pslverr %b prdata %h", pready, pslverr, prdata);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    for (int c = 0; c < RUN_CYCLES; c++) begin
      @(negedge clk);
      check_cycle("run", c);
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_xstart");
    end else begin
      $error("TEST FAILED tb_xstart: %0d errors", errors);
    end
    $finish;
  end

endmodule
