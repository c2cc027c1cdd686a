// Assertions bound to kv_map_cam.
module kv_map_cam_chk
  import kv_pkg::*;
#(
    parameter int unsigned NUM_REGS = INT_PREGS,
    parameter int unsigned LOOKUPS  = 18
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic  [ LOOKUPS-1:0]               lookup_valid,
    input logic  [ LOOKUPS-1:0][NUM_REGS-1:0] match,
    input logic  [   WIDTH-1:0]               set_valid,
    input ptag_t [   WIDTH-1:0]               set_tag,
    input logic  [   WIDTH-1:0]               clear_valid,
    input ptag_t [   WIDTH-1:0]               clear_tag,
    input logic  [NUM_REGS-1:0]               entry_valid,
    input tid_t  [NUM_REGS-1:0]               entry_owner,
    input areg_t [NUM_REGS-1:0]               entry_name
);

  localparam int unsigned COUNT_W = $clog2(NUM_REGS + 1);

  // VALID ENTRIES PER NAME
  logic [COUNT_W-1:0] name_count[NUM_THREADS][ARCH_REGS];

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int a = 0; a < ARCH_REGS; a++) begin
        name_count[t][a] = '0;
      end
    end
    for (int e = 0; e < NUM_REGS; e++) begin
      if (entry_valid[e]) begin
        name_count[entry_owner[e]][entry_name[e]] += 1'b1;
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    for (genvar a = 0; a < ARCH_REGS; a++) begin : g_name
      a_one_valid_entry :
      assert property (@(posedge clk) disable iff (!rst_n) name_count[t][a] == COUNT_W'(1))
      else $error("thread %0d register %0d has %0d valid entries", t, a, name_count[t][a]);
    end
  end

  // LOOKUPS
  for (genvar l = 0; l < LOOKUPS; l++) begin : g_lookup
    a_lookup_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) lookup_valid[l] |-> $onehot(match[l]))
    else $error("lookup %0d matches %0d entries", l, $countones(match[l]));
  end

  // WRITES
  // A set must land on a free entry, and a clear on an entry that is valid
  // or being set by another slot of the same group.
  logic [(2**PTAG_W)-1:0] valid_by_tag;
  logic [WIDTH-1:0] set_free;
  logic [WIDTH-1:0] clear_live;

  assign valid_by_tag = (2 ** PTAG_W)'(entry_valid);

  always_comb begin
    for (int s = 0; s < WIDTH; s++) begin
      set_free[s]   = !valid_by_tag[set_tag[s]];
      clear_live[s] = valid_by_tag[clear_tag[s]];
      for (int o = 0; o < WIDTH; o++) begin
        clear_live[s] = clear_live[s] || (set_valid[o] && (set_tag[o] == clear_tag[s]));
      end
    end
  end

  for (genvar s = 0; s < WIDTH; s++) begin : g_write
    a_set_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        set_valid[s] |-> (int'(set_tag[s]) < NUM_REGS));

    a_clear_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        clear_valid[s] |-> (int'(clear_tag[s]) < NUM_REGS));

    a_set_free_entry :
    assert property (@(posedge clk) disable iff (!rst_n) set_valid[s] |-> set_free[s])
    else $error("slot %0d sets entry %0d, which is valid", s, set_tag[s]);

    a_clear_live_entry :
    assert property (@(posedge clk) disable iff (!rst_n) clear_valid[s] |-> clear_live[s])
    else $error("slot %0d clears entry %0d, which is neither valid nor set", s, clear_tag[s]);

    for (genvar o = s + 1; o < WIDTH; o++) begin : g_other
      a_set_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(set_valid[s] && set_valid[o] && (set_tag[s] == set_tag[o])));
    end
  end

endmodule

bind kv_map_cam kv_map_cam_chk #(
    .NUM_REGS(NUM_REGS),
    .LOOKUPS (LOOKUPS)
) u_kv_map_cam_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_valid(lookup_valid),
    .match(match),
    .set_valid(set_valid),
    .set_tag(set_tag),
    .clear_valid(clear_valid),
    .clear_tag(clear_tag),
    .entry_valid(entry_valid),
    .entry_owner(entry_owner),
    .entry_name(entry_name)
);
