// Register read: read-port mapping, register files, bypass and issue-port drive.
module kv_regread
  import kv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kv_flush_if.unit flush,
    kv_sel_if.rr sel_a,
    kv_sel_if.rr sel_b,
    kv_sel_if.rr sel_mem,
    kv_sel_if.rr sel_fp,
    kv_wb_if.unit wbus,
    kv_bypass_if.rr bypass,
    output issue_t [NUM_ISSUE_PORTS-1:0] iss,
    kv_perf_if.rr perf
);

  localparam int unsigned INT_READS = 11;
  localparam int unsigned INT_WRITES = 9;
  localparam int unsigned FP_READS = 6;
  localparam int unsigned FP_WRITES = 6;
  localparam int unsigned MEM_READ_BASE = 8;  // shared integer reads of ports 4 to 6
  localparam int unsigned FP_THIRD_READ = 4;
  localparam int unsigned FP_STORE_READ = 5;

  // Buses that carry results of each class, in write-port order
  localparam int unsigned INT_BUS[INT_WRITES] = '{
      WB_P0,
      WB_P1,
      WB_P2,
      WB_P3,
      WB_LD0,
      WB_LD1,
      WB_FP0,
      WB_FP1,
      WB_LATE_INT
  };
  localparam int unsigned FP_BUS[FP_WRITES] = '{WB_P1, WB_LD0, WB_LD1, WB_FP0, WB_FP1, WB_LATE_FP};
  localparam int unsigned NUM_SCHED_WB = WB_LATE_INT;  // buses with a wakeup two cycles ahead

  localparam logic [NUM_WB-1:0] INT_BUS_MASK = ~(NUM_WB'(1) << WB_LATE_FP);
  localparam logic [NUM_WB-1:0] FP_BUS_MASK = (NUM_WB'(1) << WB_P1) | (NUM_WB'(1) << WB_LD0) |
      (NUM_WB'(1) << WB_LD1) | (NUM_WB'(1) << WB_FP0) | (NUM_WB'(1) << WB_FP1) |
      (NUM_WB'(1) << WB_LATE_FP);

  typedef struct packed {
    logic    valid;
    rclass_e rclass;
    ptag_t   tag;
  } source_t;

  // RR STAGE
  sel_uop_t [NUM_ISSUE_PORTS-1:0] sel_all;
  sel_uop_t [NUM_ISSUE_PORTS-1:0] rr_q;

  always_comb begin
    sel_all[PORT_ALU0] = sel_a.uop[0];
    sel_all[PORT_MUL]  = sel_a.uop[1];
    sel_all[PORT_ALU2] = sel_b.uop[0];
    sel_all[PORT_DIV]  = sel_b.uop[1];
    sel_all[PORT_LD0]  = sel_mem.uop[0];
    sel_all[PORT_LD1]  = sel_mem.uop[1];
    sel_all[PORT_ST]   = sel_mem.uop[2];
    sel_all[PORT_FP0]  = sel_fp.uop[0];
    sel_all[PORT_FP1]  = sel_fp.uop[1];
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      sel_all[p].shadow = sel_all[p].shadow & ~bypass.close_mask;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      if (!rst_n) begin
        rr_q[p].valid <= 1'b0;
      end else begin
        rr_q[p].valid <= sel_all[p].valid;
      end
      rr_q[p][$bits(sel_uop_t)-2:0] <= sel_all[p][$bits(sel_uop_t)-2:0];
    end
  end

  // RR DROP
  logic [NUM_ISSUE_PORTS-1:0] rr_live;

  always_comb begin
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      rr_live[p] = rr_q[p].valid && !is_killed(flush.kill[rr_q[p].tid], rr_q[p].rob) &&
          ((rr_q[p].shadow & bypass.cancel_mask) == '0);
    end
  end

  // READ-PORT MAPPING
  // Ports 4 to 6 share three integer reads. Store data takes the first read
  // left free by the load bases and the store base.
  source_t [NUM_ISSUE_PORTS-1:0][NUM_SRCS-1:0] src;
  logic    [                2:0]               mem_base;
  logic                                        store_fp_data;
  logic                                        third_on_fp1;
  ptag_t   [      INT_READS-1:0]               int_raddr;
  ptag_t   [       FP_READS-1:0]               fp_raddr;

  always_comb begin
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      src[p][0] = '{
          valid: rr_q[p].valid && rr_q[p].src1_valid,
          rclass: rr_q[p].src1_class,
          tag: rr_q[p].src1_tag
      };
      src[p][1] = '{
          valid: rr_q[p].valid && rr_q[p].src2_valid,
          rclass: rr_q[p].src2_class,
          tag: rr_q[p].src2_tag
      };
      src[p][2] = '{
          valid: rr_q[p].valid && rr_q[p].src3_valid,
          rclass: rr_q[p].src3_class,
          tag: rr_q[p].src3_tag
      };
    end

    for (int p = PORT_ALU0; p < PORT_LD0; p++) begin
      int_raddr[2*p]   = src[p][0].tag;
      int_raddr[2*p+1] = src[p][1].tag;
    end

    mem_base[0] = src[PORT_LD0][0].valid;
    mem_base[1] = src[PORT_LD1][0].valid;
    mem_base[2] = src[PORT_ST][0].valid;
    store_fp_data = src[PORT_ST][1].valid && src[PORT_ST][1].rclass == RC_FP;
    int_raddr[MEM_READ_BASE] = mem_base[0] ? src[PORT_LD0][0].tag : src[PORT_ST][1].tag;
    int_raddr[MEM_READ_BASE+1] = mem_base[1] ? src[PORT_LD1][0].tag : src[PORT_ST][1].tag;
    int_raddr[MEM_READ_BASE+2] = mem_base[2] ? src[PORT_ST][0].tag : src[PORT_ST][1].tag;

    third_on_fp1 = !src[PORT_FP0][2].valid;
    fp_raddr[0] = src[PORT_FP0][0].tag;
    fp_raddr[1] = src[PORT_FP0][1].tag;
    fp_raddr[2] = src[PORT_FP1][0].tag;
    fp_raddr[3] = src[PORT_FP1][1].tag;
    fp_raddr[FP_THIRD_READ] = third_on_fp1 ? src[PORT_FP1][2].tag : src[PORT_FP0][2].tag;
    fp_raddr[FP_STORE_READ] = src[PORT_ST][1].tag;
  end

  // WRITEBACK FLOPS
  // The files are written from these flops a cycle after the bus, so the
  // late bus inputs reach only the bypass data mux.
  logic    [NUM_WB-1:0] wb_write_q;
  rclass_e [NUM_WB-1:0] wb_class_q;
  ptag_t   [NUM_WB-1:0] wb_tag_q;
  xdata_t  [NUM_WB-1:0] wb_data_q;

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_WB; b++) begin
      if (!rst_n) begin
        wb_write_q[b] <= 1'b0;
      end else begin
        wb_write_q[b] <= wbus.wb[b].valid && wbus.wb[b].dst_valid;
      end
      wb_class_q[b] <= wbus.wb[b].dst_class;
      wb_tag_q[b]   <= wbus.wb[b].dst_tag;
      wb_data_q[b]  <= wbus.wb[b].data;
    end
  end

  // REGISTER FILES
  logic   [INT_WRITES-1:0] int_we;
  ptag_t  [INT_WRITES-1:0] int_waddr;
  xdata_t [INT_WRITES-1:0] int_wdata;
  xdata_t [ INT_READS-1:0] int_rdata;
  logic   [ FP_WRITES-1:0] fp_we;
  ptag_t  [ FP_WRITES-1:0] fp_waddr;
  xdata_t [ FP_WRITES-1:0] fp_wdata;
  xdata_t [  FP_READS-1:0] fp_rdata;

  always_comb begin
    for (int w = 0; w < INT_WRITES; w++) begin
      int_we[w]    = wb_write_q[INT_BUS[w]] && wb_class_q[INT_BUS[w]] == RC_INT;
      int_waddr[w] = wb_tag_q[INT_BUS[w]];
      int_wdata[w] = wb_data_q[INT_BUS[w]];
    end
    for (int w = 0; w < FP_WRITES; w++) begin
      fp_we[w]    = wb_write_q[FP_BUS[w]] && wb_class_q[FP_BUS[w]] == RC_FP;
      fp_waddr[w] = wb_tag_q[FP_BUS[w]];
      fp_wdata[w] = wb_data_q[FP_BUS[w]];
    end
  end

  kv_prf #(
      .NUM_REGS(INT_PREGS),
      .READ_PORTS(INT_READS),
      .WRITE_PORTS(INT_WRITES)
  ) u_int_prf (
      .clk(clk),
      .we(int_we),
      .waddr(int_waddr),
      .wdata(int_wdata),
      .raddr(int_raddr),
      .rdata(int_rdata)
  );

  kv_prf #(
      .NUM_REGS(FP_PREGS),
      .READ_PORTS(FP_READS),
      .WRITE_PORTS(FP_WRITES)
  ) u_fp_prf (
      .clk(clk),
      .we(fp_we),
      .waddr(fp_waddr),
      .wdata(fp_wdata),
      .raddr(fp_raddr),
      .rdata(fp_rdata)
  );

  // BYPASS SCHEDULE
  // A wakeup names the tag that its bus carries two cycles later. The
  // cluster flops it once and this flop takes it again, so the bus of every
  // operand is picked before the bus arrives. A late bus has no wakeup ahead
  // of it, and its dependents are woken only once the result has reached
  // the writeback flops.
  source_t [NUM_SCHED_WB-1:0] wake_due_q;  // on the buses this cycle

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_SCHED_WB; b++) begin
      if (!rst_n) begin
        wake_due_q[b].valid <= 1'b0;
      end else begin
        wake_due_q[b].valid <= bypass.next_valid[b];
      end
      wake_due_q[b].rclass <= bypass.next_class[b];
      wake_due_q[b].tag    <= bypass.next_tag[b];
    end
  end

  // BYPASS SELECT
  // Both selects come from flops. A bus of this cycle is taken where the
  // schedule says so, and a bus of the last cycle where its flopped tag
  // matches, because the file does not hold that result yet.
  logic [NUM_ISSUE_PORTS-1:0][NUM_SRCS-1:0][NUM_WB-1:0] due_sel;
  logic [NUM_ISSUE_PORTS-1:0][NUM_SRCS-1:0][NUM_WB-1:0] held_sel;
  logic [NUM_ISSUE_PORTS-1:0][NUM_SRCS-1:0][NUM_WB-1:0] class_buses;

  always_comb begin
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      for (int s = 0; s < NUM_SRCS; s++) begin
        due_sel[p][s] = '0;
        held_sel[p][s] = '0;
        class_buses[p][s] = (src[p][s].rclass == RC_INT) ? INT_BUS_MASK : FP_BUS_MASK;
        for (int b = 0; b < NUM_SCHED_WB; b++) begin
          due_sel[p][s][b] = src[p][s].valid && class_buses[p][s][b] &&
              wake_due_q[b].valid && wake_due_q[b].rclass == src[p][s].rclass &&
              wake_due_q[b].tag == src[p][s].tag;
        end
        for (int b = 0; b < NUM_WB; b++) begin
          held_sel[p][s][b] = src[p][s].valid && class_buses[p][s][b] &&
              wb_write_q[b] && wb_class_q[b] == src[p][s].rclass &&
              wb_tag_q[b] == src[p][s].tag;
        end
      end
    end
  end

  // BYPASS DATA
  // Buses of one cycle never carry one tag twice, so each mux is an AND-OR.
  // The file and the flopped buses settle first, and only the last level
  // waits for the buses of this cycle.
  function automatic xdata_t operand(input logic valid, input xdata_t file_data,
                                     input logic [NUM_WB-1:0] due, input logic [NUM_WB-1:0] held,
                                     input xdata_t [NUM_WB-1:0] held_data,
                                     input wb_t [NUM_WB-1:0] bus);
    xdata_t early;
    xdata_t late;
    early = '0;
    late  = '0;
    for (int b = 0; b < NUM_WB; b++) begin
      early = early | (held_data[b] & {XLEN{held[b]}});
    end
    if (held == '0) begin
      early = valid ? file_data : '0;
    end
    for (int b = 0; b < NUM_SCHED_WB; b++) begin
      late = late | (bus[b].data & {XLEN{due[b]}});
    end
    return (due != '0) ? late : early;
  endfunction

  xdata_t [NUM_ISSUE_PORTS-1:0][NUM_SRCS-1:0] file_data;
  xdata_t [NUM_ISSUE_PORTS-1:0][NUM_SRCS-1:0] opnd;
  xdata_t                                     store_int_read;

  always_comb begin
    file_data = '0;

    for (int p = PORT_ALU0; p < PORT_LD0; p++) begin
      file_data[p][0] = int_rdata[2*p];
      file_data[p][1] = int_rdata[2*p+1];
    end

    file_data[PORT_LD0][0] = int_rdata[MEM_READ_BASE];
    file_data[PORT_LD1][0] = int_rdata[MEM_READ_BASE+1];
    file_data[PORT_ST][0]  = int_rdata[MEM_READ_BASE+2];
    if (!mem_base[0]) begin
      store_int_read = int_rdata[MEM_READ_BASE];
    end else if (!mem_base[1]) begin
      store_int_read = int_rdata[MEM_READ_BASE+1];
    end else begin
      store_int_read = int_rdata[MEM_READ_BASE+2];
    end
    file_data[PORT_ST][1]  = store_fp_data ? fp_rdata[FP_STORE_READ] : store_int_read;

    file_data[PORT_FP0][0] = fp_rdata[0];
    file_data[PORT_FP0][1] = fp_rdata[1];
    file_data[PORT_FP0][2] = fp_rdata[FP_THIRD_READ];
    file_data[PORT_FP1][0] = fp_rdata[2];
    file_data[PORT_FP1][1] = fp_rdata[3];
    file_data[PORT_FP1][2] = fp_rdata[FP_THIRD_READ];
  end

  // Operands with no read port stay zero, as they always have.
  localparam logic [NUM_ISSUE_PORTS-1:0][NUM_SRCS-1:0] READ_MAP = {
    3'b111,  // port 8
    3'b111,  // port 7
    3'b011,  // port 6
    3'b001,  // port 5
    3'b001,  // port 4
    3'b011,  // port 3
    3'b011,  // port 2
    3'b011,  // port 1
    3'b011  // port 0
  };

  always_comb begin
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      for (int s = 0; s < NUM_SRCS; s++) begin
        opnd[p][s] = '0;
        if (READ_MAP[p][s]) begin
          opnd[p][s] = operand(src[p][s].valid, file_data[p][s], due_sel[p][s], held_sel[p][s],
                               wb_data_q, wbus.wb);
        end
      end
    end
  end

  // ISSUE FLOPS
  issue_t [NUM_ISSUE_PORTS-1:0] iss_d;
  issue_t [NUM_ISSUE_PORTS-1:0] iss_q;

  always_comb begin
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      iss_d[p].valid = rr_live[p];
      iss_d[p].tid = rr_q[p].tid;
      iss_d[p].rob = rr_q[p].rob;
      iss_d[p].uclass = rr_q[p].uclass;
      iss_d[p].func = rr_q[p].func;
      iss_d[p].imm = rr_q[p].imm;
      iss_d[p].pc = (p < PORT_LD0) ? rr_q[p].pc : '0;
      iss_d[p].fe_tag = (p < PORT_LD0) ? rr_q[p].fe_tag : '0;
      iss_d[p].dst_valid = rr_q[p].dst_valid;
      iss_d[p].dst_class = rr_q[p].dst_class;
      iss_d[p].dst_tag = rr_q[p].dst_tag;
      iss_d[p].ckpt_valid = rr_q[p].ckpt_valid;
      iss_d[p].ckpt = rr_q[p].ckpt;
      iss_d[p].lq_id = rr_q[p].lq_id;
      iss_d[p].sq_id = rr_q[p].sq_id;
      iss_d[p].opnd_a = opnd[p][0];
      iss_d[p].opnd_b = opnd[p][1];
      iss_d[p].opnd_c = opnd[p][2];
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      if (!rst_n) begin
        iss_q[p].valid <= 1'b0;
      end else begin
        iss_q[p].valid <= iss_d[p].valid;
      end
      iss_q[p][$bits(issue_t)-2:0] <= iss_d[p][$bits(issue_t)-2:0];
    end
  end

  // The kill of the issue cycle is applied to these valids in the engine,
  // next to the reset mask, so no path runs from the kill through this unit
  // to the ports.
  assign iss = iss_q;

  // ISSUE EVENTS
  // The counters add these without a register of their own, so the kill
  // compare of the issue cycle stays on this side of the boundary.
  logic [NUM_ISSUE_PORTS-1:0] issued_q;
  tid_t [NUM_ISSUE_PORTS-1:0] issued_tid_q;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      if (!rst_n) begin
        issued_q[p] <= 1'b0;
      end else begin
        issued_q[p] <= iss_q[p].valid && !is_killed(flush.kill[iss_q[p].tid], iss_q[p].rob);
      end
      issued_tid_q[p] <= iss_q[p].tid;
    end
  end

  assign perf.issued = issued_q;
  assign perf.issued_tid = issued_tid_q;

endmodule
