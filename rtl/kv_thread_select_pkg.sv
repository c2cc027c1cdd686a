// Resource numbering and micro-op needs used by thread select.
package kv_thread_select_pkg;
  import kv_pkg::*;

  // RESOURCES
  localparam int unsigned RES_ROB = 0;
  localparam int unsigned RES_LQ = 1;
  localparam int unsigned RES_SQ = 2;
  localparam int unsigned RES_IQ0 = 3;  // queue q is RES_IQ0 + q
  localparam int unsigned RES_INT = 7;
  localparam int unsigned RES_FP = 8;
  localparam int unsigned RES_CKPT = 9;
  localparam int unsigned NUM_RES = 10;

  // Resources drawn from a pool that every thread shares
  localparam logic [NUM_RES-1:0] SHARED_RES = 10'b11_1111_1000;

  // Resources whose offers sit in flops ahead of RN1 (tags and checkpoint ids)
  localparam logic [NUM_RES-1:0] OFFERED_RES = 10'b11_1000_0000;

  // Grants followed through RN2 and DS: queue entries, whose counts show a
  // group only once DS has written it, and reorder buffer entries for ICOUNT
  localparam logic [NUM_RES-1:0] FLIGHT_RES = 10'b00_0111_1001;
  localparam logic [NUM_RES-1:0] QUEUE_RES = 10'b00_0111_1000;

  // Pre-picked tags per class left for a recovering thread beside its restore cycle
  localparam int unsigned REG_HOLD = 2;

  // GROUPS
  localparam int unsigned POSITIONS = 2;  // threads per group
  localparam int unsigned POS_W = $clog2(POSITIONS);

  typedef logic [1:0] queue_t;
  typedef logic [CKPT_OFFERS-1:0] offer_mask_t;

  // Lookup keys of an RN1 slot
  typedef struct packed {
    logic      valid;
    tid_t      tid;
    areg_ref_t src1;
    areg_ref_t src2;
    areg_ref_t src3;
    areg_ref_t dst;
    logic      last;
  } slot_key_t;

  // Position and offer that fill an RN1 slot
  typedef struct packed {
    logic [POS_W-1:0]  pos;
    logic [SLOT_W-1:0] index;
  } slot_source_t;

  // LIMIT ARITHMETIC
  // A limit is kept a cycle early within EARLY_LOW to EARLY_HIGH. The
  // deduction taken off it in TS reaches two takes (a thread's own grant and
  // another's excess), so the high end is three takes. Below EARLY_LOW no
  // regain can lift the limit above zero, so the clamp there loses nothing.
  localparam int EARLY_LOW = -int'(WIDTH);
  localparam int EARLY_HIGH = 3 * WIDTH;
  localparam int unsigned CALC_W = PCOUNT_W + 4;

  typedef logic [TAKE_W-1:0] take_t;
  typedef logic [TAKE_W:0] deduct_t;  // up to two takes
  typedef logic signed [CALC_W-1:0] calc_t;
  typedef logic [NUM_RES-1:0] res_mask_t;

  // An early value is kept as a level, bit i set when the value is at least
  // EARLY_LOW + i. The clamp keeps every value at EARLY_LOW or above, so bit
  // 0 is always set.
  localparam int unsigned EARLY_SPAN = EARLY_HIGH - EARLY_LOW;

  typedef logic [EARLY_SPAN:0] early_level_t;

  function automatic early_level_t early_level(input calc_t value);
    early_level_t level;
    for (int i = 0; i <= EARLY_SPAN; i++) begin
      level[i] = (i == 0) || (value >= calc_t'(EARLY_LOW + i));
    end
    return level;
  endfunction

  // Threads whose kill is valid this cycle
  function automatic tmask_t kill_mask(input kill_t [NUM_THREADS-1:0] kill);
    tmask_t mask;
    for (int t = 0; t < NUM_THREADS; t++) mask[t] = kill[t].valid;
    return mask;
  endfunction

  function automatic take_t sat_take(input calc_t value);
    if (value < 0) return '0;
    if (value > calc_t'(WIDTH)) return take_t'(WIDTH);
    return take_t'(value);
  endfunction

  // Reads entry index of a prefix row. An index past the row reads zero, so
  // a netlist and the simulator agree.
  function automatic take_t prefix_at(input take_t [WIDTH:0] row, input take_t index);
    take_t value;
    value = '0;
    for (int i = 0; i <= WIDTH; i++) begin
      if (index == take_t'(i)) value = row[i];
    end
    return value;
  endfunction

  // PREFIX LEVELS
  // A prefix count is also kept as a level, bit j set when it is at least j,
  // so the fit compares it with a limit through a few gates and no adder.
  typedef logic [WIDTH:0] level_t;

  function automatic level_t level_add(input level_t level, input logic one);
    return one ? {level[WIDTH-1:0], 1'b1} : level;
  endfunction

  function automatic take_t level_count(input level_t level);
    take_t count;
    count = '0;
    for (int j = 1; j <= WIDTH; j++) begin
      if (level[j] && (j == WIDTH || !level[j+1])) count = take_t'(j);
    end
    return count;
  endfunction

  // LIMIT ROOMS
  // A limit reaches the fit as its room, bit j set when the limit is at
  // least j, so the compare with a prefix level is a plain AND-OR.
  typedef logic [WIDTH:1] room_t;

  // A limit before its regain is kept as a reach over -WIDTH to WIDTH, bit i
  // set when the limit is at least i - WIDTH. A regain of g then shifts the
  // reach into a room with no adder and no clamp.
  localparam int unsigned REACH_W = 2 * WIDTH + 1;

  typedef logic [REACH_W-1:0] reach_t;

  // A take or deduction part that shifts a level is decoded one-hot
  typedef logic [WIDTH:0] take_hot_t;

  function automatic take_hot_t take_hot(input take_t value);
    take_hot_t hot;
    for (int k = 0; k <= WIDTH; k++) hot[k] = value == take_t'(k);
    return hot;
  endfunction

  // Bit i of the result is bit i + a of the level, for the one-hot amount a
  function automatic early_level_t level_down(input early_level_t level, input take_hot_t amount);
    early_level_t shifted;
    shifted = '0;
    for (int a = 0; a <= WIDTH; a++) begin
      for (int i = 0; i + a <= EARLY_SPAN; i++) begin
        if (amount[a] && level[i+a]) shifted[i] = 1'b1;
      end
    end
    return shifted;
  endfunction

  function automatic room_t room_of(input take_t limit);
    room_t room;
    for (int j = 1; j <= WIDTH; j++) room[j] = limit >= take_t'(j);
    return room;
  endfunction

  // Room of the limit plus the regain, the same as the sum clamped to a take
  function automatic room_t room_regained(input reach_t reach, input take_t regain);
    room_t room;
    room = '0;
    for (int g = 0; g < 2 ** TAKE_W; g++) begin
      for (int j = 1; j <= WIDTH; j++) begin
        if (j - g + int'(WIDTH) >= 0) begin
          if (regain == take_t'(g) && reach[j-g+int'(WIDTH)]) room[j] = 1'b1;
        end
      end
    end
    return room;
  endfunction

  // The count is above the limit
  function automatic logic level_over(input level_t level, input room_t room);
    logic over;
    over = 1'b0;
    for (int j = 1; j <= WIDTH; j++) begin
      if (level[j] && !room[j]) over = 1'b1;
    end
    return over;
  endfunction

  // The sum of two counts is above the limit. A sum past WIDTH is above
  // every limit.
  function automatic logic level_sum_over(input level_t first, input level_t second,
                                          input room_t room);
    logic over;
    over = 1'b0;
    for (int x = 0; x <= WIDTH; x++) begin
      for (int y = 0; y <= WIDTH; y++) begin
        if (x + y >= 1 && first[x] && second[y]) begin
          if (x + y > WIDTH) over = 1'b1;
          else if (!room[x+y]) over = 1'b1;
        end
      end
    end
    return over;
  endfunction

  // TAKES
  // Fits only shrink as a prefix grows, so a take is the edge of its fit
  // vector, kept one-hot
  function automatic logic [WIDTH:0] take_edge(input logic [WIDTH:1] fits);
    logic [WIDTH+1:0] padded;
    logic [  WIDTH:0] edge_at;
    padded = {1'b0, fits, 1'b1};
    for (int k = 0; k <= WIDTH; k++) begin
      edge_at[k] = padded[k] && !padded[k+1];
    end
    return edge_at;
  endfunction

  function automatic take_t take_count(input logic [WIDTH:0] edge_at);
    take_t count;
    count = '0;
    for (int k = 1; k <= WIDTH; k++) begin
      if (edge_at[k]) count |= take_t'(k);
    end
    return count;
  endfunction

  // MICRO-OP NEEDS
  // Micro-ops with an exception or without a unit take a reorder buffer entry only.
  // verilator lint_off UNUSEDSIGNAL
  // Only the class, destination and flags of a micro-op decide what it needs.
  function automatic logic uop_executes(input uop_t uop);
    return !uop.exc_valid && (uop.uclass inside {UC_ALU, UC_BR, UC_MUL, UC_DIV, UC_I2F,
                                                 UC_LOAD, UC_STORE, UC_FP, UC_FDIV});
  endfunction

  function automatic res_mask_t uop_needs(input uop_t uop, input logic [1:0] queue);
    res_mask_t needs;
    needs = '0;
    needs[RES_ROB] = 1'b1;
    if (uop_executes(uop)) begin
      needs[RES_LQ] = (uop.uclass == UC_LOAD);
      needs[RES_SQ] = (uop.uclass == UC_STORE);
      needs[RES_IQ0+int'(queue)] = 1'b1;
      needs[RES_INT] = uop.dst.valid && (uop.dst.rclass == RC_INT) && (uop.dst.areg != '0);
      needs[RES_FP] = uop.dst.valid && (uop.dst.rclass == RC_FP);
      needs[RES_CKPT] = uop.needs_ckpt;
    end
    return needs;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
