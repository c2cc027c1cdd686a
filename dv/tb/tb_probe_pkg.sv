`timescale 1ns / 1ps

package tb_probe_pkg;
  import kv_pkg::*;
  import tb_isa_pkg::*;

  // CAP WRITES IN FLIGHT
  // Each round blocks the head on a held load, fills one resource with micro-ops of its kind and
  // lowers that resource's cap below what the thread holds. The queue rounds write as the round
  // starts, because a queue fills within a few cycles and the write must meet the thread still
  // taking.
  typedef struct {
    limit_e      kind;
    int unsigned lowered;  // cap written in flight
    int unsigned trigger;  // held before the write, more than this, or zero to write as the round starts
    int unsigned length;  // micro-ops of the kind behind the blocking load
  } cap_round_t;

  localparam int unsigned CAP_CHECK_SPAN = 40;  // cycles judged from W+2
  localparam logic [63:0] CAP_ROUND_DATA = RANDOM_DATA + 64'h100;

  cap_round_t cap_rounds[$];
  logic [63:0] cap_round_pc[$];  // blocking load of each round

  function automatic void cap_round_list();
    cap_rounds.delete();
    cap_rounds.push_back('{kind: LIMIT_INT, lowered: 20, trigger: 60, length: 150});
    cap_rounds.push_back('{kind: LIMIT_FP, lowered: 20, trigger: 60, length: 150});
    cap_rounds.push_back('{kind: LIMIT_IQ_A, lowered: 8, trigger: 0, length: 60});
    cap_rounds.push_back('{kind: LIMIT_IQ_B, lowered: 8, trigger: 0, length: 60});
    cap_rounds.push_back('{kind: LIMIT_IQ_MEM, lowered: 8, trigger: 0, length: 60});
    cap_rounds.push_back('{kind: LIMIT_IQ_FP, lowered: 8, trigger: 0, length: 60});
    cap_rounds.push_back('{kind: LIMIT_CKPT, lowered: 4, trigger: 20, length: 60});
    cap_rounds.push_back('{kind: LIMIT_INT, lowered: 0, trigger: 60, length: 150});
  endfunction

  function automatic logic [11:0] cap_address(input limit_e kind);
    case (kind)
      LIMIT_INT: return 12'h020;
      LIMIT_FP: return 12'h024;
      LIMIT_IQ_A: return 12'h028;
      LIMIT_IQ_B: return 12'h02C;
      LIMIT_IQ_MEM: return 12'h030;
      LIMIT_IQ_FP: return 12'h034;
      default: return 12'h038;
    endcase
  endfunction

  // Reset values of the caps in the product build
  function automatic int unsigned cap_reset_value(input limit_e kind);
    case (kind)
      LIMIT_INT: return 192;
      LIMIT_FP: return 128;
      LIMIT_IQ_MEM: return 40;
      default: return 32;
    endcase
  endfunction

  // REPLAY PAIRS
  // Each group is two independent loads and one dependent of each, offered together.
  localparam int unsigned PAIR_GROUPS = 40;
  localparam int unsigned PAIR_GAP = 30;  // least cycles between the takes of two groups
  localparam logic [63:0] PAIR_DATA = RANDOM_DATA + 64'h300;

  logic [63:0] pair_pc[$];  // first load of each group, then the exit call

  // IMAGES
  function automatic string probe_named();
    string name;
    if (!$value$plusargs("PROBE=%s", name)) name = "";
    return name;
  endfunction

  function automatic logic [63:0] build_probe(input tb_memory image, input string name);
    scenario_image s;
    s = new(image);
    s.prologue();
    case (name)
      "cap_write": begin
        cap_round_list();
        cap_round_pc.delete();
        foreach (cap_rounds[r]) begin
          image.write64(CAP_ROUND_DATA + 64'(8 * r), LIMIT_POINTER);
          cap_round_pc.push_back(s.pc);
          if (cap_rounds[r].kind == LIMIT_IQ_FP) s.put(insn_fld(5'd9, 5'd31, 12'(12'h100 + 8 * r)));
          else s.put(insn_ld(5'd9, 5'd31, 12'(12'h100 + 8 * r)));
          for (int unsigned i = 0; i < cap_rounds[r].length; i++) s.put(s.limit_insn(cap_rounds[r].kind, i));
        end
      end
      "replay_pairs": begin
        pair_pc.delete();
        for (int unsigned g = 0; g < PAIR_GROUPS; g++) begin
          image.write64(PAIR_DATA + 64'(16 * g), 64'(1000 + g));
          image.write64(PAIR_DATA + 64'(16 * g + 8), 64'(2000 + g));
          pair_pc.push_back(s.pc);
          s.put(insn_ld(5'd5, 5'd31, 12'(12'h300 + 16 * g)));
          s.put(insn_ld(5'd6, 5'd31, 12'(12'h300 + 16 * g + 8)));
          s.put(enc_r(7'b0, 5'd0, 5'd5, 3'b000, 5'd7, 7'b0110011));  // add x7, x5, x0
          s.put(enc_r(7'b0, 5'd0, 5'd6, 3'b000, 5'd8, 7'b0110011));  // add x8, x6, x0
        end
        pair_pc.push_back(s.pc);
      end
      default: begin
        // reset_stream: with +MISS_PCT=100 each load holds the head while the stream fills the engine
        for (int unsigned k = 0; k < 8; k++) begin
          image.write64(CAP_ROUND_DATA + 64'(8 * k), 64'(k));
          s.put(insn_ld(5'd9, 5'd31, 12'(12'h100 + 8 * k)));
          s.alu_stream(240);
        end
      end
    endcase
    s.epilogue();
    return MEM_BASE;
  endfunction

  function automatic logic [63:0] pair_address(input int unsigned g, input int unsigned l);
    return PAIR_DATA + 64'(16 * g + 8 * l);
  endfunction

endpackage
