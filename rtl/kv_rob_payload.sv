// Banked payload and store ids of the reorder buffer.
module kv_rob_payload
  import kv_pkg::*;
  import kv_rob_pkg::*;
(
    input  logic                                  clk,
    input  rn_slot_t [      WIDTH-1:0]            ds_slot,
    input  logic     [      WIDTH-1:0]            ds_write,
    input  row_t     [NUM_THREADS-1:0][BANKS-1:0] row,        // window row of each bank
    input  bank_t    [NUM_THREADS-1:0]            head_bank,
    output payload_t [NUM_THREADS-1:0][BANKS-1:0] view,       // head + k of each thread
    output sq_id_t   [NUM_THREADS-1:0][WIDTH-1:0] sq_view
);

  // The smallest partition must hold a whole row of banks.
  if (ROB_ENTRIES / NUM_THREADS < BANKS) begin : g_partition_check
    $error("a reorder buffer partition is smaller than the bank count");
  end

  // WRITE DATA
  payload_t [WIDTH-1:0] ds_payload;
  row_t     [WIDTH-1:0] ds_row;
  sq_id_t   [WIDTH-1:0] ds_sq;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      logic plain;
      plain = !ds_slot[i].uop.exc_valid;
      ds_payload[i].pc = ds_slot[i].uop.pc;
      ds_payload[i].dst_valid = ds_slot[i].uop.dst.valid;
      ds_payload[i].dst_class = ds_slot[i].uop.dst.rclass;
      ds_payload[i].dst_areg = ds_slot[i].uop.dst.areg;
      ds_payload[i].dst_tag = ds_slot[i].pdst;
      ds_payload[i].old_tag = ds_slot[i].pdst_old;
      ds_payload[i].is_load = plain && ds_slot[i].uop.uclass == UC_LOAD;
      ds_payload[i].is_store = plain && ds_slot[i].uop.uclass == UC_STORE;
      ds_payload[i].lq_id = ds_slot[i].lq_id;
      ds_row[i] = ds_slot[i].rob[ROB_IDX_W-1:BANK_W];
      ds_sq[i] = ds_slot[i].sq_id;
    end
  end

  // WRITE PORT SELECT
  // Slots of one thread hold consecutive ids, and a group has at most two
  // threads, so a bank takes at most one write from each thread. Port 0 of a
  // bank takes the first thread's slot and port 1 the second thread's, with
  // the slot picked here once for the bank instead of at every row.
  logic [WIDTH-1:0] second_thread;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      second_thread[i] = ds_slot[i].tid != ds_slot[0].tid;
    end
  end

  // BANKS
  // Each bank has a read port per thread, addressed by the window row
  // register alone, so the reads run beside the commit pick and only the
  // slot assembly waits for it.
  payload_t [BANKS-1:0][NUM_THREADS-1:0] payload_rdata;
  sq_id_t   [BANKS-1:0][NUM_THREADS-1:0] sq_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic     [GROUP_THREADS-1:0][WIDTH-1:0] select;  // slot of each write port
    logic     [GROUP_THREADS-1:0]            we;
    row_t     [GROUP_THREADS-1:0]            waddr;
    payload_t [GROUP_THREADS-1:0]            payload_wdata;
    sq_id_t   [GROUP_THREADS-1:0]            sq_wdata;
    row_t     [  NUM_THREADS-1:0]            raddr;

    always_comb begin
      for (int p = 0; p < GROUP_THREADS; p++) begin
        waddr[p] = '0;
        payload_wdata[p] = '0;
        sq_wdata[p] = '0;
        for (int i = 0; i < WIDTH; i++) begin
          select[p][i] = ds_write[i] && ds_slot[i].rob[BANK_W-1:0] == bank_t'(b)
                         && second_thread[i] == (p == SECOND_THREAD);
          waddr[p] = waddr[p] | ({ROW_W{select[p][i]}} & ds_row[i]);
          payload_wdata[p] = payload_wdata[p] | ({$bits(payload_t) {select[p][i]}} & ds_payload[i]);
          sq_wdata[p] = sq_wdata[p] | ({SQ_ID_W{select[p][i]}} & ds_sq[i]);
        end
        we[p] = |select[p];
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        raddr[t] = row[t][b];
      end
    end

    kv_ram_mp #(
        .DEPTH(BANK_DEPTH),
        .DATA_W($bits(payload_t)),
        .WRITE_PORTS(GROUP_THREADS),
        .READ_PORTS(NUM_THREADS)
    ) u_payload (
        .clk(clk),
        .we(we),
        .waddr(waddr),
        .wdata(payload_wdata),
        .raddr(raddr),
        .rdata(payload_rdata[b])
    );

    kv_ram_mp #(
        .DEPTH(BANK_DEPTH),
        .DATA_W(SQ_ID_W),
        .WRITE_PORTS(GROUP_THREADS),
        .READ_PORTS(NUM_THREADS)
    ) u_store_id (
        .clk(clk),
        .we(we),
        .waddr(waddr),
        .wdata(sq_wdata),
        .raddr(raddr),
        .rdata(sq_rdata[b])
    );
  end

  // WINDOW ORDER
  // Entry k of a window sits in the bank k places after the head's bank.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int k = 0; k < BANKS; k++) begin
        bank_t b;
        b = head_bank[t] + bank_t'(k);
        view[t][k] = payload_rdata[b][t];
        if (k < WIDTH) begin
          sq_view[t][k] = sq_rdata[b][t];
        end
      end
    end
  end

endmodule
