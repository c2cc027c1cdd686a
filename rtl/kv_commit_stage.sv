// Register stage between commit and the units that release its registers.
module kv_commit_stage
  import kv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kv_commit_if.unit commit,
    kv_commit_if.stage release_out
);

  // RELEASE REGISTER
  commit_t [      WIDTH-1:0]             cm_q;
  ptag_t   [      WIDTH-1:0]             old_tag_q;
  logic    [NUM_THREADS-1:0][TAKE_W-1:0] count_q;
  logic    [NUM_THREADS-1:0][TAKE_W-1:0] int_count_q;
  logic    [NUM_THREADS-1:0][TAKE_W-1:0] fp_count_q;
  logic    [NUM_THREADS-1:0][TAKE_W-1:0] load_count_q;
  logic    [NUM_THREADS-1:0][       1:0] store_count_q;

  // The payload is not reset, because it is read only behind a valid slot.
  always_ff @(posedge clk) begin
    cm_q      <= commit.cm;
    old_tag_q <= commit.old_tag;
    if (!rst_n) begin
      for (int i = 0; i < WIDTH; i++) begin
        cm_q[i].valid <= 1'b0;
      end
      count_q       <= '0;
      int_count_q   <= '0;
      fp_count_q    <= '0;
      load_count_q  <= '0;
      store_count_q <= '0;
    end else begin
      count_q       <= commit.count;
      int_count_q   <= commit.int_count;
      fp_count_q    <= commit.fp_count;
      load_count_q  <= commit.load_count;
      store_count_q <= commit.store_count;
    end
  end

  // OUTPUTS
  assign release_out.cm          = cm_q;
  assign release_out.old_tag     = old_tag_q;
  assign release_out.count       = count_q;
  assign release_out.int_count   = int_count_q;
  assign release_out.fp_count    = fp_count_q;
  assign release_out.load_count  = load_count_q;
  assign release_out.store_count = store_count_q;

endmodule
