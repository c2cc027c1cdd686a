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
    kv_wake_if.sink wake,
    output wakeup_t [1:0] wake_late,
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
  localparam int unsigned LATE_INT = 0;
  localparam int unsigned LATE_FP = 1;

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
      sel_all[p].shadow = sel_all[p].shadow & ~wake.close_mask;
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
          ((rr_q[p].shadow & wake.cancel_mask) == '0);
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
      int_we[w] = wbus.wb[INT_BUS[w]].valid && wbus.wb[INT_BUS[w]].dst_valid
                  && wbus.wb[INT_BUS[w]].dst_class == RC_INT;
      int_waddr[w] = wbus.wb[INT_BUS[w]].dst_tag;
      int_wdata[w] = wbus.wb[INT_BUS[w]].data;
    end
    for (int w = 0; w < FP_WRITES; w++) begin
      fp_we[w] = wbus.wb[FP_BUS[w]].valid && wbus.wb[FP_BUS[w]].dst_valid
                 && wbus.wb[FP_BUS[w]].dst_class == RC_FP;
      fp_waddr[w] = wbus.wb[FP_BUS[w]].dst_tag;
      fp_wdata[w] = wbus.wb[FP_BUS[w]].data;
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

  // BYPASS
  // Each operand takes a matching bus of this cycle over the file, as an
  // AND-OR mux because at most one bus carries a tag.
  function automatic xdata_t operand(input source_t source, input xdata_t file_data,
                                     input wb_t [NUM_WB-1:0] bus);
    logic   hit;
    xdata_t value;
    hit   = 1'b0;
    value = '0;
    for (int w = 0; w < INT_WRITES; w++) begin
      if (source.rclass == RC_INT && bus[INT_BUS[w]].valid && bus[INT_BUS[w]].dst_valid
          && bus[INT_BUS[w]].dst_class == RC_INT && bus[INT_BUS[w]].dst_tag == source.tag) begin
        hit   = 1'b1;
        value = value | bus[INT_BUS[w]].data;
      end
    end
    for (int w = 0; w < FP_WRITES; w++) begin
      if (source.rclass == RC_FP && bus[FP_BUS[w]].valid && bus[FP_BUS[w]].dst_valid
          && bus[FP_BUS[w]].dst_class == RC_FP && bus[FP_BUS[w]].dst_tag == source.tag) begin
        hit   = 1'b1;
        value = value | bus[FP_BUS[w]].data;
      end
    end
    if (!source.valid) begin
      return '0;
    end
    return hit ? value : file_data;
  endfunction

  xdata_t [NUM_ISSUE_PORTS-1:0][NUM_SRCS-1:0] opnd;
  xdata_t                                     store_int_read;

  always_comb begin
    opnd = '0;

    for (int p = PORT_ALU0; p < PORT_LD0; p++) begin
      opnd[p][0] = operand(src[p][0], int_rdata[2*p], wbus.wb);
      opnd[p][1] = operand(src[p][1], int_rdata[2*p+1], wbus.wb);
    end

    opnd[PORT_LD0][0] = operand(src[PORT_LD0][0], int_rdata[MEM_READ_BASE], wbus.wb);
    opnd[PORT_LD1][0] = operand(src[PORT_LD1][0], int_rdata[MEM_READ_BASE+1], wbus.wb);
    opnd[PORT_ST][0]  = operand(src[PORT_ST][0], int_rdata[MEM_READ_BASE+2], wbus.wb);
    if (!mem_base[0]) begin
      store_int_read = int_rdata[MEM_READ_BASE];
    end else if (!mem_base[1]) begin
      store_int_read = int_rdata[MEM_READ_BASE+1];
    end else begin
      store_int_read = int_rdata[MEM_READ_BASE+2];
    end
    opnd[PORT_ST][1] =
        operand(src[PORT_ST][1], store_fp_data ? fp_rdata[FP_STORE_READ] : store_int_read, wbus.wb);

    opnd[PORT_FP0][0] = operand(src[PORT_FP0][0], fp_rdata[0], wbus.wb);
    opnd[PORT_FP0][1] = operand(src[PORT_FP0][1], fp_rdata[1], wbus.wb);
    opnd[PORT_FP0][2] = operand(src[PORT_FP0][2], fp_rdata[FP_THIRD_READ], wbus.wb);
    opnd[PORT_FP1][0] = operand(src[PORT_FP1][0], fp_rdata[2], wbus.wb);
    opnd[PORT_FP1][1] = operand(src[PORT_FP1][1], fp_rdata[3], wbus.wb);
    opnd[PORT_FP1][2] = operand(src[PORT_FP1][2], fp_rdata[FP_THIRD_READ], wbus.wb);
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

  always_comb begin
    for (int p = 0; p < NUM_ISSUE_PORTS; p++) begin
      iss[p] = iss_q[p];
      iss[p].valid = iss_q[p].valid && !is_killed(flush.kill[iss_q[p].tid], iss_q[p].rob);
      perf.issued[p] = iss[p].valid;
      perf.issued_tid[p] = iss_q[p].tid;
    end
  end

  // LATE WAKEUP
  // A late result is written at the end of its cycle, so its wakeup goes out
  // one cycle later. Its dependents then read the file.
  localparam int unsigned LATE_BUS[2] = '{WB_LATE_INT, WB_LATE_FP};

  logic    [1:0] late_valid_q;
  rclass_e [1:0] late_class_q;
  ptag_t   [1:0] late_tag_q;
  tid_t    [1:0] late_tid_q;
  rob_id_t [1:0] late_rob_q;

  always_ff @(posedge clk) begin
    for (int c = LATE_INT; c <= LATE_FP; c++) begin
      if (!rst_n) begin
        late_valid_q[c] <= 1'b0;
      end else begin
        late_valid_q[c] <= wbus.wb[LATE_BUS[c]].valid && wbus.wb[LATE_BUS[c]].dst_valid
                           && !is_killed(flush.kill[wbus.wb[LATE_BUS[c]].tid],
                                         wbus.wb[LATE_BUS[c]].rob);
      end
      late_class_q[c] <= wbus.wb[LATE_BUS[c]].dst_class;
      late_tag_q[c]   <= wbus.wb[LATE_BUS[c]].dst_tag;
      late_tid_q[c]   <= wbus.wb[LATE_BUS[c]].tid;
      late_rob_q[c]   <= wbus.wb[LATE_BUS[c]].rob;
    end
  end

  always_comb begin
    for (int c = LATE_INT; c <= LATE_FP; c++) begin
      wake_late[c].valid = late_valid_q[c] && !is_killed(flush.kill[late_tid_q[c]], late_rob_q[c]);
      wake_late[c].rclass = late_class_q[c];
      wake_late[c].tag = late_tag_q[c];
      wake_late[c].shadow = '0;
      wake_late[c].tid = late_tid_q[c];
    end
  end

endmodule
