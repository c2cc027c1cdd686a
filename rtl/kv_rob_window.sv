// Queue pointers, commit window and head event registers of the reorder buffer.
module kv_rob_window
  import kv_pkg::*;
  import kv_rob_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic settle,
    input rob_count_t part_size,
    input rob_idx_t part_mask,
    input rob_idx_t [NUM_THREADS-1:0] part_base,
    input kill_t [NUM_THREADS-1:0] kill,
    input take_t [NUM_THREADS-1:0] ds_count,
    input logic [NUM_THREADS-1:0][WIDTH:0] take_hot,
    input flags_t [NUM_THREADS-1:0][AHEAD-1:0] flag_next,
    input logic [NUM_THREADS-1:0][WIDTH:0] pending_next,
    input logic [NUM_THREADS-1:0][WIDTH:0][XLEN-1:0] pc_next,
    input tmask_t irq,
    input tmask_t active,
    output rob_id_t [NUM_THREADS-1:0] head_q,
    output rob_id_t [NUM_THREADS-1:0] tail_q,
    output rob_id_t [NUM_THREADS-1:0][AHEAD-1:0] win_q,
    output flags_t [NUM_THREADS-1:0][WIDTH-1:0] flag_q,  // flags of head + 0 to 5
    output gates_t [NUM_THREADS-1:0] gates_q,
    output row_t [NUM_THREADS-1:0][BANKS-1:0] row_q,  // window row of each bank
    output bank_t [NUM_THREADS-1:0] head_bank,
    output logic [NUM_THREADS-1:0] head_exc_q,
    output logic [NUM_THREADS-1:0] head_refetch_q,
    output logic [NUM_THREADS-1:0] head_irq_q,  // interrupt can be taken
    output logic [NUM_THREADS-1:0][XLEN-1:0] head_pc_q
);

  // Pointers are kept relative to the thread's queue (wrap bit and offset),
  // so a repartition only clears them.
  function automatic rob_id_t ptr_add(input rob_id_t ptr, input take_t amount,
                                      input rob_idx_t mask);
    logic [ROB_IDX_W:0] sum;
    logic               carry;
    sum   = {1'b0, ptr[ROB_IDX_W-1:0]} + (ROB_IDX_W + 1)'(amount);
    carry = |(sum & ~{1'b0, mask});
    return {ptr[ROB_IDX_W] ^ carry, sum[ROB_IDX_W-1:0] & mask};
  endfunction

  // NEXT TAIL
  rob_id_t [NUM_THREADS-1:0] tail_d;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_id_t kill_ptr;
      kill_ptr = {kill[t].rob[ROB_IDX_W], kill[t].rob[ROB_IDX_W-1:0] & part_mask};
      if (kill[t].valid && kill[t].all) begin
        tail_d[t] = head_q[t];
      end else if (kill[t].valid) begin
        tail_d[t] = ptr_add(kill_ptr, take_t'(1), part_mask);
      end else begin
        tail_d[t] = ptr_add(tail_q[t], ds_count[t], part_mask);
      end
    end
  end

  // ENTRIES FROM THE HEAD
  rob_id_t [NUM_THREADS-1:0][REACH-1:0] ahead;  // head + j, absolute

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_bank[t] = win_q[t][0][BANK_W-1:0];
      for (int j = 0; j < REACH; j++) begin
        ahead[t][j] = id_ahead(head_q[t], (ROB_IDX_W + 1)'(j), part_mask, part_size, part_base[t]);
      end
    end
  end

  // STORE GATES
  // Which entries of a window have fewer than one or two stores ahead of
  // them, and where its first and second stores are, depend on the store
  // flags alone. They are worked out for every next window and registered
  // with it, so no store count lies ahead of the thread pick. The done
  // flags stay out of them, because completions arrive late in the cycle.
  function automatic gates_t store_gates(input flags_t [WIDTH-1:0] window);
    gates_t       gates;
    store_count_t stores;
    gates  = '0;
    stores = '0;
    for (int k = 0; k < WIDTH; k++) begin
      for (int a = 0; a <= STORES_PER_CYCLE; a++) begin
        gates.gate[a][k] = stores < store_count_t'(a);
      end
      gates.first[k]  = window[k].store && stores == 2'd0;
      gates.second[k] = window[k].store && stores == 2'd1;
      if (window[k].store && stores != store_count_t'(STORES_PER_CYCLE)) begin
        stores = stores + 2'd1;
      end
    end
    return gates;
  endfunction

  // POINTER UPDATE
  // The one-hot take selects the next head, window, flags, gates and rows.
  rob_id_t [NUM_THREADS-1:0]            head_d;
  rob_id_t [NUM_THREADS-1:0][AHEAD-1:0] win_d;
  flags_t  [NUM_THREADS-1:0][WIDTH-1:0] flag_d;
  row_t    [NUM_THREADS-1:0][BANKS-1:0] row_d;
  logic    [NUM_THREADS-1:0]            head_pending_d;
  logic    [NUM_THREADS-1:0][ XLEN-1:0] head_pc_d;
  gates_t  [NUM_THREADS-1:0]            gates_d;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      rob_id_t next_head;
      row_t    row_mask;
      row_t    base_row;
      next_head = '0;
      win_d[t] = '0;
      flag_d[t] = '0;
      row_d[t] = '0;
      head_pending_d[t] = 1'b0;
      head_pc_d[t] = '0;
      gates_d[t] = '0;
      row_mask = part_mask[ROB_IDX_W-1:BANK_W];
      base_row = part_base[t][ROB_IDX_W-1:BANK_W];
      for (int n = 0; n <= WIDTH; n++) begin
        row_t  row;
        row_t  next_row;
        bank_t bank;
        row = ahead[t][n][ROB_IDX_W-1:BANK_W];
        bank = ahead[t][n][BANK_W-1:0];
        next_row = base_row | ((row + row_t'(1)) & row_mask);
        if (take_hot[t][n]) begin
          next_head = next_head | ahead[t][n];
          win_d[t] = win_d[t] | ahead[t][n+:AHEAD];
          flag_d[t] = flag_d[t] | flag_next[t][n+:WIDTH];
          head_pending_d[t] = head_pending_d[t] | pending_next[t][n];
          head_pc_d[t] = head_pc_d[t] | pc_next[t][n];
          gates_d[t] = gates_d[t] | store_gates(flag_next[t][n+:WIDTH]);
          for (int b = 0; b < BANKS; b++) begin
            row_d[t][b] = row_d[t][b] | ((bank_t'(b) >= bank) ? row : next_row);
          end
        end
      end
      head_d[t] = {next_head[ROB_IDX_W], next_head[ROB_IDX_W-1:0] & part_mask};
    end
  end

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n || settle) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
    end
  end

  // The window leaves reset at the head of the reset partition. It is not
  // reloaded at a repartition, but follows the cleared head, and is right
  // once the decode is.
  localparam part_t RESET_PART = mode_partition(MODE_SMT1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int k = 0; k < AHEAD; k++) begin
          win_q[t][k] <= {1'b0, RESET_PART.rob_base[t][ROB_IDX_W-1:0] | ROB_IDX_W'(k)};
        end
        for (int b = 0; b < BANKS; b++) begin
          row_q[t][b] <= RESET_PART.rob_base[t][ROB_IDX_W-1:BANK_W];
        end
      end
      flag_q  <= '0;
      gates_q <= '0;
    end else begin
      win_q   <= win_d;
      flag_q  <= flag_d;
      gates_q <= gates_d;
      row_q   <= row_d;
    end
  end

  // HEAD EVENTS
  // The head events leave from registers, loaded with the events of the
  // next head. An exception still in the event flops blocks an interrupt at
  // the head, although it does not mark the entry yet. The interrupt request
  // and the active mask are taken into the interrupt register here, so they
  // reach the commit take and the commit register from a register.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_exc_q <= '0;
      head_refetch_q <= '0;
      head_irq_q <= '0;
      head_pc_q <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        logic exc;
        logic refetch;
        logic open;
        exc = flag_d[t][0].valid && flag_d[t][0].done && flag_d[t][0].fault && !flag_d[t][0].viol;
        refetch = flag_d[t][0].valid && flag_d[t][0].viol;
        open = flag_d[t][0].valid && !exc && !refetch && !head_pending_d[t];
        head_exc_q[t] <= exc;
        head_refetch_q[t] <= refetch;
        head_irq_q[t] <= open && irq[t] && active[t];
        head_pc_q[t] <= flag_d[t][0].valid ? head_pc_d[t] : '0;
      end
    end
  end

endmodule
