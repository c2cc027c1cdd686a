`timescale 1ns / 1ps

package tb_isa_pkg;
  import kv_pkg::*;

  // MEMORY MAP
  localparam logic [63:0] MEM_BASE = 64'h0001_0000;
  localparam logic [63:0] MEM_BYTES = 64'h0004_0000;
  localparam logic [31:0] NOP_INSN = 32'h0000_0013;  // addi x0, x0, 0
  localparam logic [63:0] RANDOM_DATA = 64'h0003_0000;  // data area of random images

  // EXCEPTION CAUSES
  localparam logic [5:0] EXC_FETCH_FAULT = 6'd1;
  localparam logic [5:0] EXC_ILLEGAL = 6'd2;
  localparam logic [5:0] EXC_BREAK = 6'd3;
  localparam logic [5:0] EXC_LOAD_ALIGN = 6'd4;
  localparam logic [5:0] EXC_LOAD_FAULT = 6'd5;
  localparam logic [5:0] EXC_STORE_ALIGN = 6'd6;
  localparam logic [5:0] EXC_STORE_FAULT = 6'd7;
  localparam logic [5:0] EXC_ECALL = 6'd8;

  // OPERATIONS
  // func[7:0] holds the operation, func[8] selects imm as the second operand.
  typedef enum logic [7:0] {
    OP_ADD = 8'd0, OP_SUB, OP_SLL, OP_SLT, OP_SLTU, OP_XOR, OP_SRL, OP_SRA, OP_OR, OP_AND,
    OP_ADDW, OP_SUBW, OP_SLLW, OP_SRLW, OP_SRAW, OP_LUI, OP_AUIPC,
    OP_BEQ = 8'd32, OP_BNE, OP_BLT, OP_BGE, OP_BLTU, OP_BGEU, OP_JAL, OP_JALR,
    OP_MUL = 8'd48, OP_MULH, OP_MULHSU, OP_MULHU, OP_MULW,
    OP_DIV = 8'd64, OP_DIVU, OP_REM, OP_REMU, OP_DIVW, OP_DIVUW, OP_REMW, OP_REMUW,
    OP_FMV_D_X = 8'd80, OP_FMV_W_X, OP_FCVT_D_W, OP_FCVT_D_L,
    OP_LB = 8'd96, OP_LH, OP_LW, OP_LD, OP_LBU, OP_LHU, OP_LWU, OP_FLW, OP_FLD,
    OP_SB = 8'd112, OP_SH, OP_SW, OP_SD, OP_FSW, OP_FSD,
    OP_FADD = 8'd128, OP_FSUB, OP_FMUL, OP_FEQ, OP_FLT, OP_FLE, OP_FSGNJ, OP_FSGNJN, OP_FSGNJX,
    OP_FMV_X_D, OP_FMV_X_W, OP_FCVT_W_D, OP_FCVT_L_D,
    OP_FDIV = 8'd160, OP_FSQRT,
    OP_FENCE = 8'd176, OP_SYSTEM, OP_ILLEGAL
  } op_e;

  localparam int unsigned FUNC_USE_IMM = 8;

  // STEP RECORD
  typedef struct {
    logic [63:0] pc;
    logic [31:0] insn;
    uop_t        uop;
    logic        rd_valid;  // architectural write, x0 excluded
    logic        rd_class;
    logic [4:0]  rd;
    logic [63:0] value;
    logic [63:0] old_value;
    logic        exc;
    logic [5:0]  cause;
    logic [63:0] tval;
    logic [63:0] next_pc;
    logic        is_store;
    logic [63:0] mem_addr;
    logic [63:0] mem_old;  // doubleword before the store
  } step_t;

  // ERRORS
  int unsigned error_count = 0;

  // An ECALL with a7 = 93 is the exit call, the only trap that a resumed test does not return from
  function automatic logic resumes(input logic [5:0] cause, input logic [63:0] a7);
    return cause != EXC_ECALL || a7 != 64'd93;
  endfunction

  function automatic void report_error(input string reason);
    error_count++;
    $error("%s", reason);
  endfunction

  // A check that can fire every cycle counts each fault but prints its first eight only
  function automatic void report_capped(inout longint faults, input string reason);
    faults++;
    if (faults <= 8) report_error(reason);
    else error_count++;
  endfunction

  // HELPERS
  function automatic logic [63:0] sext32(input logic [31:0] v);
    return {{32{v[31]}}, v};
  endfunction

  function automatic areg_ref_t int_reg(input logic [4:0] r);
    areg_ref_t ref_reg;
    ref_reg.valid = 1'b1;
    ref_reg.rclass = RC_INT;
    ref_reg.areg = r;
    return ref_reg;
  endfunction

  function automatic areg_ref_t fp_reg(input logic [4:0] r);
    areg_ref_t ref_reg;
    ref_reg.valid = 1'b1;
    ref_reg.rclass = RC_FP;
    ref_reg.areg = r;
    return ref_reg;
  endfunction

  function automatic logic [15:0] make_func(input op_e op, input logic use_imm);
    logic [15:0] func;
    func = '0;
    func[7:0] = op;
    func[FUNC_USE_IMM] = use_imm;
    return func;
  endfunction

  function automatic int unsigned mem_size(input op_e op);
    case (op)
      OP_LB, OP_LBU, OP_SB: return 1;
      OP_LH, OP_LHU, OP_SH: return 2;
      OP_LW, OP_LWU, OP_FLW, OP_SW, OP_FSW: return 4;
      default: return 8;
    endcase
  endfunction

  // DECODER
  function automatic uop_t decode(input logic [63:0] pc, input logic [31:0] insn);
    uop_t uop;
    logic [6:0] opcode;
    logic [4:0] rd, rs1, rs2, rs3;
    logic [2:0] f3;
    logic [6:0] f7;
    logic [31:0] imm_i, imm_s, imm_b, imm_u, imm_j;
    logic legal;
    logic rm_ok;
    op_e op;

    opcode = insn[6:0];
    rd = insn[11:7];
    f3 = insn[14:12];
    rs1 = insn[19:15];
    rs2 = insn[24:20];
    rs3 = insn[31:27];
    f7 = insn[31:25];
    imm_i = {{20{insn[31]}}, insn[31:20]};
    imm_s = {{20{insn[31]}}, insn[31:25], insn[11:7]};
    imm_b = {{19{insn[31]}}, insn[31], insn[7], insn[30:25], insn[11:8], 1'b0};
    imm_u = {insn[31:12], 12'b0};
    imm_j = {{11{insn[31]}}, insn[31], insn[19:12], insn[20], insn[30:21], 1'b0};
    rm_ok = (f3 == 3'b000) || (f3 == 3'b111);  // only round to nearest even

    uop = '0;
    uop.pc = pc;
    uop.uclass = UC_ALU;
    legal = 1'b1;
    op = OP_ILLEGAL;

    case (opcode)
      7'b0110111: begin
        op = OP_LUI;
        uop.imm = imm_u;
        uop.dst = int_reg(rd);
      end
      7'b0010111: begin
        op = OP_AUIPC;
        uop.imm = imm_u;
        uop.dst = int_reg(rd);
      end
      7'b1101111: begin
        uop.uclass = UC_BR;
        op = OP_JAL;
        uop.imm = imm_j;
        uop.dst = int_reg(rd);
      end
      7'b1100111: begin
        uop.uclass = UC_BR;
        op = OP_JALR;
        uop.imm = imm_i;
        uop.src1 = int_reg(rs1);
        uop.dst = int_reg(rd);
        uop.needs_ckpt = 1'b1;
        legal = (f3 == 3'b000);
      end
      7'b1100011: begin
        uop.uclass = UC_BR;
        uop.imm = imm_b;
        uop.src1 = int_reg(rs1);
        uop.src2 = int_reg(rs2);
        uop.needs_ckpt = 1'b1;
        case (f3)
          3'b000: op = OP_BEQ;
          3'b001: op = OP_BNE;
          3'b100: op = OP_BLT;
          3'b101: op = OP_BGE;
          3'b110: op = OP_BLTU;
          3'b111: op = OP_BGEU;
          default: legal = 1'b0;
        endcase
      end
      7'b0000011, 7'b0000111: begin
        uop.uclass = UC_LOAD;
        uop.imm = imm_i;
        uop.src1 = int_reg(rs1);
        uop.dst = (opcode[2]) ? fp_reg(rd) : int_reg(rd);
        if (opcode[2]) begin
          case (f3)
            3'b010: op = OP_FLW;
            3'b011: op = OP_FLD;
            default: legal = 1'b0;
          endcase
        end else begin
          case (f3)
            3'b000: op = OP_LB;
            3'b001: op = OP_LH;
            3'b010: op = OP_LW;
            3'b011: op = OP_LD;
            3'b100: op = OP_LBU;
            3'b101: op = OP_LHU;
            3'b110: op = OP_LWU;
            default: legal = 1'b0;
          endcase
        end
      end
      7'b0100011, 7'b0100111: begin
        uop.uclass = UC_STORE;
        uop.imm = imm_s;
        uop.src1 = int_reg(rs1);
        uop.src2 = (opcode[2]) ? fp_reg(rs2) : int_reg(rs2);
        if (opcode[2]) begin
          case (f3)
            3'b010: op = OP_FSW;
            3'b011: op = OP_FSD;
            default: legal = 1'b0;
          endcase
        end else begin
          case (f3)
            3'b000: op = OP_SB;
            3'b001: op = OP_SH;
            3'b010: op = OP_SW;
            3'b011: op = OP_SD;
            default: legal = 1'b0;
          endcase
        end
      end
      7'b0010011, 7'b0011011: begin
        uop.imm = imm_i;
        uop.src1 = int_reg(rs1);
        uop.dst = int_reg(rd);
        if (opcode[3]) begin
          case (f3)
            3'b000: op = OP_ADDW;
            3'b001: begin
              op = OP_SLLW;
              legal = (f7 == 7'b0);
            end
            3'b101: begin
              op = f7[5] ? OP_SRAW : OP_SRLW;
              legal = ({f7[6], f7[4:0]} == 6'b0);
            end
            default: legal = 1'b0;
          endcase
        end else begin
          case (f3)
            3'b000: op = OP_ADD;
            3'b010: op = OP_SLT;
            3'b011: op = OP_SLTU;
            3'b100: op = OP_XOR;
            3'b110: op = OP_OR;
            3'b111: op = OP_AND;
            3'b001: begin
              op = OP_SLL;
              legal = (insn[31:26] == 6'b0);
            end
            default: begin
              op = insn[30] ? OP_SRA : OP_SRL;
              legal = ({insn[31], insn[29:26]} == 5'b0);
            end
          endcase
        end
        uop.func = make_func(op, 1'b1);
      end
      7'b0110011, 7'b0111011: begin
        uop.src1 = int_reg(rs1);
        uop.src2 = int_reg(rs2);
        uop.dst = int_reg(rd);
        if (f7 == 7'b0000001) begin
          uop.uclass = (f3[2]) ? UC_DIV : UC_MUL;
          if (opcode[3]) begin
            case (f3)
              3'b000: op = OP_MULW;
              3'b100: op = OP_DIVW;
              3'b101: op = OP_DIVUW;
              3'b110: op = OP_REMW;
              3'b111: op = OP_REMUW;
              default: legal = 1'b0;
            endcase
          end else begin
            case (f3)
              3'b000: op = OP_MUL;
              3'b001: op = OP_MULH;
              3'b010: op = OP_MULHSU;
              3'b011: op = OP_MULHU;
              3'b100: op = OP_DIV;
              3'b101: op = OP_DIVU;
              3'b110: op = OP_REM;
              default: op = OP_REMU;
            endcase
          end
        end else if (f7 == 7'b0000000 || f7 == 7'b0100000) begin
          if (opcode[3]) begin
            case (f3)
              3'b000: op = f7[5] ? OP_SUBW : OP_ADDW;
              3'b001: op = OP_SLLW;
              3'b101: op = f7[5] ? OP_SRAW : OP_SRLW;
              default: legal = 1'b0;
            endcase
            legal = legal && (!f7[5] || f3 == 3'b000 || f3 == 3'b101);
          end else begin
            case (f3)
              3'b000: op = f7[5] ? OP_SUB : OP_ADD;
              3'b001: op = OP_SLL;
              3'b010: op = OP_SLT;
              3'b011: op = OP_SLTU;
              3'b100: op = OP_XOR;
              3'b101: op = f7[5] ? OP_SRA : OP_SRL;
              3'b110: op = OP_OR;
              default: op = OP_AND;
            endcase
            legal = !f7[5] || f3 == 3'b000 || f3 == 3'b101;
          end
        end else begin
          legal = 1'b0;
        end
      end
      7'b1010011: begin
        uop.uclass = UC_FP;
        uop.src1 = fp_reg(rs1);
        uop.src2 = fp_reg(rs2);
        uop.dst = fp_reg(rd);
        case (f7)
          7'b0000001: begin
            op = OP_FADD;
            legal = rm_ok;
          end
          7'b0000101: begin
            op = OP_FSUB;
            legal = rm_ok;
          end
          7'b0001001: begin
            op = OP_FMUL;
            legal = rm_ok;
          end
          7'b0001101: begin
            uop.uclass = UC_FDIV;
            op = OP_FDIV;
            legal = rm_ok;
          end
          7'b0101101: begin
            uop.uclass = UC_FDIV;
            uop.src2 = '0;
            op = OP_FSQRT;
            legal = rm_ok && (rs2 == 5'd0);
          end
          7'b0010001: begin
            case (f3)
              3'b000: op = OP_FSGNJ;
              3'b001: op = OP_FSGNJN;
              3'b010: op = OP_FSGNJX;
              default: legal = 1'b0;
            endcase
          end
          7'b1010001: begin
            uop.dst = int_reg(rd);
            case (f3)
              3'b010: op = OP_FEQ;
              3'b001: op = OP_FLT;
              3'b000: op = OP_FLE;
              default: legal = 1'b0;
            endcase
          end
          7'b1110001, 7'b1110000: begin
            uop.dst = int_reg(rd);
            uop.src2 = '0;
            op = f7[0] ? OP_FMV_X_D : OP_FMV_X_W;
            legal = (f3 == 3'b000) && (rs2 == 5'd0);
          end
          7'b1111001, 7'b1111000: begin
            uop.uclass = UC_I2F;
            uop.src1 = int_reg(rs1);
            uop.src2 = '0;
            op = f7[0] ? OP_FMV_D_X : OP_FMV_W_X;
            legal = (f3 == 3'b000) && (rs2 == 5'd0);
          end
          7'b1101001: begin
            uop.uclass = UC_I2F;
            uop.src1 = int_reg(rs1);
            uop.src2 = '0;
            op = (rs2 == 5'd0) ? OP_FCVT_D_W : OP_FCVT_D_L;
            legal = rm_ok && (rs2 == 5'd0 || rs2 == 5'd2);
          end
          7'b1100001: begin
            uop.dst = int_reg(rd);
            uop.src2 = '0;
            op = (rs2 == 5'd0) ? OP_FCVT_W_D : OP_FCVT_L_D;
            legal = (f3 == 3'b001) && (rs2 == 5'd0 || rs2 == 5'd2);
          end
          default: legal = 1'b0;
        endcase
      end
      7'b0001111: begin
        uop.uclass = UC_NONE;
        op = OP_FENCE;
      end
      7'b1110011: begin
        uop.uclass = UC_NONE;
        op = OP_SYSTEM;
        uop.exc_valid = 1'b1;
        if (insn == 32'h0000_0073) begin
          uop.exc_cause = EXC_ECALL;
        end else if (insn == 32'h0010_0073) begin
          uop.exc_cause = EXC_BREAK;
        end else begin
          legal = 1'b0;
        end
      end
      default: legal = 1'b0;
    endcase

    if (uop.func == '0) begin
      uop.func = make_func(op, 1'b0);
    end
    if (!legal) begin
      uop = '0;
      uop.pc = pc;
      uop.uclass = UC_NONE;
      uop.func = make_func(OP_ILLEGAL, 1'b0);
      uop.imm = insn;
      uop.exc_valid = 1'b1;
      uop.exc_cause = EXC_ILLEGAL;
    end
    return uop;
  endfunction

  // Fetch outside memory, found by the front end
  function automatic uop_t fetch_fault_uop(input logic [63:0] pc);
    uop_t uop;
    uop = '0;
    uop.pc = pc;
    uop.uclass = UC_NONE;
    uop.func = make_func(OP_ILLEGAL, 1'b0);
    uop.exc_valid = 1'b1;
    uop.exc_cause = EXC_FETCH_FAULT;
    return uop;
  endfunction

  // INTEGER EXECUTION
  function automatic logic [63:0] alu_result(input logic [15:0] func, input logic [63:0] a,
                                             input logic [63:0] b_reg, input logic [31:0] imm,
                                             input logic [63:0] pc);
    logic [63:0] b;
    logic [31:0] w;
    b = func[FUNC_USE_IMM] ? sext32(imm) : b_reg;
    case (op_e'(func[7:0]))
      OP_ADD: return a + b;
      OP_SUB: return a - b;
      OP_SLL: return a << b[5:0];
      OP_SLT: return {63'b0, $signed(a) < $signed(b)};
      OP_SLTU: return {63'b0, a < b};
      OP_XOR: return a ^ b;
      OP_SRL: return a >> b[5:0];
      OP_SRA: return $signed(a) >>> b[5:0];
      OP_OR: return a | b;
      OP_AND: return a & b;
      OP_ADDW: begin
        w = a[31:0] + b[31:0];
        return sext32(w);
      end
      OP_SUBW: begin
        w = a[31:0] - b[31:0];
        return sext32(w);
      end
      OP_SLLW: begin
        w = a[31:0] << b[4:0];
        return sext32(w);
      end
      OP_SRLW: begin
        w = a[31:0] >> b[4:0];
        return sext32(w);
      end
      OP_SRAW: begin
        w = $signed(a[31:0]) >>> b[4:0];
        return sext32(w);
      end
      OP_LUI: return sext32(imm);
      OP_AUIPC: return pc + sext32(imm);
      default: return 64'h0;
    endcase
  endfunction

  function automatic logic [63:0] mul_result(input logic [15:0] func, input logic [63:0] a,
                                             input logic [63:0] b);
    logic [127:0] product;
    logic [63:0] low;
    case (op_e'(func[7:0]))
      OP_MUL: return a * b;
      OP_MULW: begin
        low = a * b;
        return sext32(low[31:0]);
      end
      OP_MULH: product = $signed({{64{a[63]}}, a}) * $signed({{64{b[63]}}, b});
      OP_MULHSU: product = {{64{a[63]}}, a} * {64'b0, b};
      default: product = {64'b0, a} * {64'b0, b};
    endcase
    return product[127:64];
  endfunction

  function automatic logic [63:0] div_result(input logic [15:0] func, input logic [63:0] a,
                                             input logic [63:0] b);
    logic [31:0] aw, bw, rw;
    aw = a[31:0];
    bw = b[31:0];
    case (op_e'(func[7:0]))
      OP_DIV: begin
        if (b == 0) return '1;
        if (a == 64'h8000_0000_0000_0000 && b == '1) return a;
        return $signed(a) / $signed(b);
      end
      OP_DIVU: begin
        if (b == 0) return '1;
        return a / b;
      end
      OP_REM: begin
        if (b == 0) return a;
        if (a == 64'h8000_0000_0000_0000 && b == '1) return 64'h0;
        return $signed(a) % $signed(b);
      end
      OP_REMU: begin
        if (b == 0) return a;
        return a % b;
      end
      OP_DIVW: begin
        if (bw == 0) rw = '1;
        else if (aw == 32'h8000_0000 && bw == '1) rw = aw;
        else rw = $signed(aw) / $signed(bw);
      end
      OP_DIVUW: begin
        if (bw == 0) rw = '1;
        else rw = aw / bw;
      end
      OP_REMW: begin
        if (bw == 0) rw = aw;
        else if (aw == 32'h8000_0000 && bw == '1) rw = 32'h0;
        else rw = $signed(aw) % $signed(bw);
      end
      default: begin
        if (bw == 0) rw = aw;
        else rw = aw % bw;
      end
    endcase
    return sext32(rw);
  endfunction

  // Returns the next PC of a branch and whether it is taken.
  function automatic logic [63:0] branch_next(input logic [15:0] func, input logic [63:0] a,
                                              input logic [63:0] b, input logic [31:0] imm,
                                              input logic [63:0] pc);
    logic taken;
    case (op_e'(func[7:0]))
      OP_JAL: return pc + sext32(imm);
      OP_JALR: return (a + sext32(imm)) & ~64'h1;
      OP_BEQ: taken = (a == b);
      OP_BNE: taken = (a != b);
      OP_BLT: taken = ($signed(a) < $signed(b));
      OP_BGE: taken = ($signed(a) >= $signed(b));
      OP_BLTU: taken = (a < b);
      default: taken = (a >= b);
    endcase
    return taken ? pc + sext32(imm) : pc + 64'd4;
  endfunction

  // FLOATING POINT
  function automatic logic is_nan(input logic [63:0] v);
    return (v[62:52] == 11'h7ff) && (v[51:0] != 0);
  endfunction

  function automatic logic [63:0] canonical(input logic [63:0] v);
    return is_nan(v) ? 64'h7ff8_0000_0000_0000 : v;
  endfunction

  function automatic logic [63:0] fp_to_int(input logic [63:0] v, input logic word);
    real r;
    logic [63:0] result;
    r = $bitstoreal(v);
    if (word) begin
      if (is_nan(v) || r >= 2147483648.0) return 64'h0000_0000_7fff_ffff;
      if (r <= -2147483649.0) return 64'hffff_ffff_8000_0000;
      result = longint'(r < 0.0 ? -$floor(-r) : $floor(r));
      return sext32(result[31:0]);
    end
    if (is_nan(v) || r >= 9223372036854775808.0) return 64'h7fff_ffff_ffff_ffff;
    if (r < -9223372036854775808.0) return 64'h8000_0000_0000_0000;
    return longint'(r < 0.0 ? -$floor(-r) : $floor(r));
  endfunction

  function automatic logic [63:0] i2f_result(input logic [15:0] func, input logic [63:0] a);
    real r;
    case (op_e'(func[7:0]))
      OP_FMV_D_X: return a;
      OP_FMV_W_X: return {32'hffff_ffff, a[31:0]};
      OP_FCVT_D_W: begin
        r = real'(int'(a[31:0]));
        return $realtobits(r);
      end
      default: begin
        r = real'(longint'(a));
        return $realtobits(r);
      end
    endcase
  endfunction

  function automatic logic [63:0] fp_result(input logic [15:0] func, input logic [63:0] a,
                                            input logic [63:0] b);
    real ra, rb;
    logic nan_in;
    ra = $bitstoreal(a);
    rb = $bitstoreal(b);
    nan_in = is_nan(a) || is_nan(b);
    case (op_e'(func[7:0]))
      OP_FADD: return canonical($realtobits(ra + rb));
      OP_FSUB: return canonical($realtobits(ra - rb));
      OP_FMUL: return canonical($realtobits(ra * rb));
      OP_FDIV: return canonical($realtobits(ra / rb));
      OP_FSQRT: begin
        if (is_nan(a) || (a[63] && a[62:0] != 0)) return 64'h7ff8_0000_0000_0000;
        return $realtobits($sqrt(ra));
      end
      OP_FEQ: return {63'b0, !nan_in && ra == rb};
      OP_FLT: return {63'b0, !nan_in && ra < rb};
      OP_FLE: return {63'b0, !nan_in && ra <= rb};
      OP_FSGNJ: return {b[63], a[62:0]};
      OP_FSGNJN: return {~b[63], a[62:0]};
      OP_FSGNJX: return {a[63] ^ b[63], a[62:0]};
      OP_FMV_X_D: return a;
      OP_FMV_X_W: return sext32(a[31:0]);
      OP_FCVT_W_D: return fp_to_int(a, 1'b1);
      default: return fp_to_int(a, 1'b0);
    endcase
  endfunction

  // MEMORY ACCESS RULES
  // Returns zero when the access is allowed, else the exception cause.
  function automatic logic [5:0] access_fault(input logic [63:0] addr, input op_e op,
                                              input logic is_store);
    int unsigned size;
    size = mem_size(op);
    if ((addr & 64'(size - 1)) != 0) return is_store ? EXC_STORE_ALIGN : EXC_LOAD_ALIGN;
    if (addr < MEM_BASE || addr + size > MEM_BASE + MEM_BYTES) begin
      return is_store ? EXC_STORE_FAULT : EXC_LOAD_FAULT;
    end
    return 6'd0;
  endfunction

  function automatic logic [63:0] load_extract(input op_e op, input logic [63:0] addr,
                                               input logic [63:0] word);
    logic [63:0] shifted;
    shifted = word >> (8 * addr[2:0]);
    case (op)
      OP_LB: return {{56{shifted[7]}}, shifted[7:0]};
      OP_LBU: return {56'b0, shifted[7:0]};
      OP_LH: return {{48{shifted[15]}}, shifted[15:0]};
      OP_LHU: return {48'b0, shifted[15:0]};
      OP_LW: return sext32(shifted[31:0]);
      OP_LWU: return {32'b0, shifted[31:0]};
      OP_FLW: return {32'hffff_ffff, shifted[31:0]};
      default: return shifted;
    endcase
  endfunction

  function automatic logic [63:0] byte_mask(input op_e op, input logic [63:0] addr);
    logic [63:0] mask;
    case (mem_size(op))
      1: mask = 64'hff;
      2: mask = 64'hffff;
      4: mask = 64'hffff_ffff;
      default: mask = '1;
    endcase
    return mask << (8 * addr[2:0]);
  endfunction

  function automatic logic [63:0] store_merge(input op_e op, input logic [63:0] addr,
                                              input logic [63:0] data, input logic [63:0] word);
    logic [63:0] mask;
    mask = byte_mask(op, addr);
    return (word & ~mask) | ((data << (8 * addr[2:0])) & mask);
  endfunction

  // MEMORY
  class tb_memory;
    logic [63:0] words[longint unsigned];
    logic [63:0] image_low;
    logic [63:0] image_high;

    function new();
      image_low = '1;
      image_high = '0;
    endfunction

    function logic [63:0] read64(input logic [63:0] addr);
      longint unsigned index;
      index = addr >> 3;
      if (words.exists(index)) return words[index];
      return 64'h0;
    endfunction

    function void write64(input logic [63:0] addr, input logic [63:0] data);
      words[addr>>3] = data;
    endfunction

    function void write_byte(input logic [63:0] addr, input logic [7:0] data);
      logic [63:0] word;
      word = read64(addr);
      word[8*addr[2:0]+:8] = data;
      write64(addr, word);
      if (addr < image_low) image_low = addr;
      if (addr + 1 > image_high) image_high = addr + 1;
    endfunction

    function void write32(input logic [63:0] addr, input logic [31:0] data);
      for (int i = 0; i < 4; i++) begin
        write_byte(addr + 64'(i), data[8*i+:8]);
      end
    endfunction

    // Instruction fetch supplies NOPs outside the loaded image.
    function logic [31:0] fetch(input logic [63:0] addr);
      logic [63:0] word;
      if (addr < image_low || addr >= image_high) return NOP_INSN;
      word = read64(addr);
      return addr[2] ? word[63:32] : word[31:0];
    endfunction

    function logic in_image(input logic [63:0] addr);
      return addr >= image_low && addr < image_high;
    endfunction

    // Reads the hex format of objcopy, byte wide or wider. Wider words are little endian and
    // their addresses count words.
    function int load_hex(input string path);
      int fd;
      int count;
      int unit;
      string token;
      string tokens[$];
      logic [63:0] addr;
      logic [63:0] value;
      fd = $fopen(path, "r");
      if (fd == 0) return -1;
      while ($fscanf(fd, "%s", token) == 1) tokens.push_back(token);
      $fclose(fd);
      unit = 1;
      foreach (tokens[i]) begin
        if (tokens[i].getc(0) != "@") begin
          unit = tokens[i].len() / 2;
          break;
        end
      end
      addr = '0;
      count = 0;
      foreach (tokens[i]) begin
        if (tokens[i].getc(0) == "@") begin
          addr = tokens[i].substr(1, tokens[i].len() - 1).atohex();
          addr = addr * unit;
        end else begin
          // atohex gives 32 bits, so the bytes are converted one at a time
          for (int b = 0; b < tokens[i].len() / 2; b++) begin
            value = tokens[i].substr(tokens[i].len() - 2 * b - 2, tokens[i].len() - 2 * b - 1).atohex();
            write_byte(addr, value[7:0]);
            addr++;
            count++;
          end
        end
      end
      return count;
    endfunction

    // Writes a byte range in the same hex format, for building an executable from an image
    function void dump_hex(input int fd, input logic [63:0] low, input logic [63:0] high);
      logic [63:0] word;
      $fdisplay(fd, "@%08h", low);
      for (logic [63:0] addr = low; addr < high; addr++) begin
        word = read64(addr);
        $fwrite(fd, "%02h%s", word[8*addr[2:0]+:8], (addr[3:0] == 4'hf) ? "\n" : " ");
      end
      $fdisplay(fd, "");
    endfunction

    function void copy_from(input tb_memory other);
      words = other.words;
      image_low = other.image_low;
      image_high = other.image_high;
    endfunction
  endclass

  // INSTRUCTION-SET MODEL
  class rv_model;
    tb_memory imem;
    tb_memory dmem;
    logic [63:0] pc;
    logic [63:0] xreg[32];
    logic [63:0] freg[32];
    logic [63:0] entry;

    function new(input tb_memory image, input logic [63:0] start);
      imem = image;
      dmem = new();
      entry = start;
      reset();
    endfunction

    function void reset();
      dmem.copy_from(imem);
      pc = entry;
      for (int r = 0; r < 32; r++) begin
        xreg[r] = '0;
        freg[r] = '0;
      end
    endfunction

    function logic [63:0] read_src(input areg_ref_t src);
      if (!src.valid) return 64'h0;
      if (src.rclass == RC_FP) return freg[src.areg];
      return (src.areg == 0) ? 64'h0 : xreg[src.areg];
    endfunction

    // Executes one instruction. Exceptions leave the state unchanged.
    function step_t step();
      step_t s;
      logic [63:0] a, b, addr;
      logic [5:0] fault;
      op_e op;

      s = '{default: '0};
      s.pc = pc;
      s.insn = imem.fetch(pc);
      s.uop = decode(pc, s.insn);
      if (pc < MEM_BASE || pc >= MEM_BASE + MEM_BYTES) begin
        s.insn = '0;
        s.uop = fetch_fault_uop(pc);
      end
      s.next_pc = pc + 64'd4;
      op = op_e'(s.uop.func[7:0]);
      a = read_src(s.uop.src1);
      b = read_src(s.uop.src2);

      if (s.uop.exc_valid) begin
        s.exc = 1'b1;
        s.cause = s.uop.exc_cause;
        s.tval = (s.cause == EXC_FETCH_FAULT || s.cause == EXC_BREAK) ? pc : 64'h0;
        return s;
      end

      case (s.uop.uclass)
        UC_ALU: s.value = alu_result(s.uop.func, a, b, s.uop.imm, pc);
        UC_BR: begin
          s.value = pc + 64'd4;
          s.next_pc = branch_next(s.uop.func, a, b, s.uop.imm, pc);
        end
        UC_MUL: s.value = mul_result(s.uop.func, a, b);
        UC_DIV: s.value = div_result(s.uop.func, a, b);
        UC_I2F: s.value = i2f_result(s.uop.func, a);
        UC_FP, UC_FDIV: s.value = fp_result(s.uop.func, a, b);
        UC_LOAD, UC_STORE: begin
          addr = a + sext32(s.uop.imm);
          fault = access_fault(addr, op, s.uop.uclass == UC_STORE);
          if (fault != 0) begin
            s.exc = 1'b1;
            s.cause = fault;
            s.tval = addr;
            return s;
          end
          s.mem_addr = addr;
          if (s.uop.uclass == UC_LOAD) begin
            s.value = load_extract(op, addr, dmem.read64(addr));
          end else begin
            s.is_store = 1'b1;
            s.mem_old = dmem.read64(addr);
            dmem.write64(addr, store_merge(op, addr, b, s.mem_old));
          end
        end
        default: ;
      endcase

      if (s.uop.dst.valid && !(s.uop.dst.rclass == RC_INT && s.uop.dst.areg == 0)) begin
        s.rd_valid = 1'b1;
        s.rd_class = s.uop.dst.rclass;
        s.rd = s.uop.dst.areg;
        if (s.rd_class == RC_FP) begin
          s.old_value = freg[s.rd];
          freg[s.rd] = s.value;
        end else begin
          s.old_value = xreg[s.rd];
          xreg[s.rd] = s.value;
        end
      end
      pc = s.next_pc;
      return s;
    endfunction

    // Reverses a step, youngest first.
    function void undo(input step_t s);
      if (s.is_store) dmem.write64(s.mem_addr, s.mem_old);
      if (s.rd_valid) begin
        if (s.rd_class == RC_FP) freg[s.rd] = s.old_value;
        else xreg[s.rd] = s.old_value;
      end
      pc = s.pc;
    endfunction
  endclass

  // RANDOM IMAGES
  // Class weights in the order ALU, BR, MUL, DIV, I2F, LOAD, STORE, FP, FDIV, NONE.
  typedef int unsigned mix_t[10];

  function automatic logic [31:0] enc_r(input logic [6:0] f7, input logic [4:0] rs2,
                                        input logic [4:0] rs1, input logic [2:0] f3,
                                        input logic [4:0] rd, input logic [6:0] opcode);
    return {f7, rs2, rs1, f3, rd, opcode};
  endfunction

  function automatic logic [31:0] enc_i(input logic [11:0] imm, input logic [4:0] rs1,
                                        input logic [2:0] f3, input logic [4:0] rd,
                                        input logic [6:0] opcode);
    return {imm, rs1, f3, rd, opcode};
  endfunction

  function automatic logic [31:0] enc_s(input logic [11:0] imm, input logic [4:0] rs2,
                                        input logic [4:0] rs1, input logic [2:0] f3,
                                        input logic [6:0] opcode);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], opcode};
  endfunction

  function automatic logic [31:0] enc_b(input logic [12:0] offset, input logic [4:0] rs2,
                                        input logic [4:0] rs1, input logic [2:0] f3);
    return {offset[12], offset[10:5], rs2, rs1, f3, offset[4:1], offset[11], 7'b1100011};
  endfunction

  function automatic logic [31:0] enc_j(input logic [20:0] offset, input logic [4:0] rd);
    return {offset[20], offset[10:1], offset[11], offset[19:12], rd, 7'b1101111};
  endfunction

  class random_image;
    tb_memory image;
    mix_t mix;
    int unsigned length;
    int unsigned distance;  // preferred dependence distance, 0 for none
    int unsigned fault_pct;  // share of faulting loads and illegal words, for resumed traps
    logic [4:0] recent_int[$];
    logic [4:0] recent_fp[$];

    localparam logic [4:0] BASE_REG = 5'd31;  // data base, never written in the body
    localparam logic [4:0] LINK_REG = 5'd30;  // target of JALR pairs

    function new(input tb_memory mem, input mix_t weights, input int unsigned count,
                 input int unsigned dep_distance);
      image = mem;
      mix = weights;
      length = count;
      distance = dep_distance;
      fault_pct = 0;
    endfunction

    function logic [4:0] pick_int_src();
      if (distance != 0 && recent_int.size() >= distance && $urandom_range(3) != 0) begin
        return recent_int[recent_int.size()-distance];
      end
      return 5'($urandom_range(29));
    endfunction

    function logic [4:0] pick_fp_src();
      if (distance != 0 && recent_fp.size() >= distance && $urandom_range(3) != 0) begin
        return recent_fp[recent_fp.size()-distance];
      end
      return 5'($urandom_range(31));
    endfunction

    function logic [4:0] pick_int_dst();
      logic [4:0] rd;
      rd = 5'($urandom_range(29));
      recent_int.push_back(rd);
      if (recent_int.size() > 16) void'(recent_int.pop_front());
      return rd;
    endfunction

    function logic [4:0] pick_fp_dst();
      logic [4:0] rd;
      rd = 5'($urandom_range(31));
      recent_fp.push_back(rd);
      if (recent_fp.size() > 16) void'(recent_fp.pop_front());
      return rd;
    endfunction

    function int unsigned pick_class();
      int unsigned total, draw;
      total = 0;
      foreach (mix[i]) total += mix[i];
      draw = $urandom_range(total - 1);
      foreach (mix[i]) begin
        if (draw < mix[i]) return i;
        draw -= mix[i];
      end
      return 0;
    endfunction

    // Writes the image at MEM_BASE and returns its entry point.
    function logic [63:0] build();
      logic [63:0] pc;
      logic [31:0] insn;
      logic [31:0] word;
      int unsigned skip;
      logic [2:0] f3;
      logic [11:0] offset;
      pc = MEM_BASE;

      // Prologue, every register written
      image.write32(pc, {RANDOM_DATA[31:12], BASE_REG, 7'b0110111});
      pc += 4;
      for (int r = 1; r < 31; r++) begin
        word = $urandom();
        image.write32(pc, {word[31:12], 5'(r), 7'b0110111});
        image.write32(pc + 4, enc_i(word[11:0], 5'(r), 3'b000, 5'(r), 7'b0011011));
        pc += 8;
      end
      for (int r = 0; r < 32; r++) begin
        image.write32(pc, enc_r(7'b1111001, 5'd0, 5'($urandom_range(1, 29)), 3'b000, 5'(r),
                                7'b1010011));
        pc += 4;
      end

      // Data area
      for (int i = 0; i < 1024; i++) begin
        image.write64(RANDOM_DATA + 64'(8 * i), {$urandom(), $urandom()});
      end

      // Body
      for (int unsigned n = 0; n < length; n++) begin
        if (fault_pct != 0 && $urandom_range(99) < fault_pct) begin
          insn = ($urandom_range(1) != 0) ? enc_i(12'd0, 5'd0, 3'b011, pick_int_dst(), 7'b0000011) : 32'h0;
          image.write32(pc, insn);
          pc += 4;
          continue;
        end
        case (pick_class())
          0: begin
            case ($urandom_range(3))
              0: insn = enc_i(12'($urandom()), pick_int_src(), 3'($urandom_range(7)) & 3'b110,
                              pick_int_dst(), 7'b0010011);
              1: insn = enc_r(($urandom_range(1) != 0) ? 7'b0100000 : 7'b0000000, pick_int_src(),
                              pick_int_src(), 3'b000, pick_int_dst(), 7'b0110011);
              2: begin
                f3 = 3'($urandom_range(7));
                insn = enc_r((f3 == 3'b101 && $urandom_range(1) != 0) ? 7'b0100000 : 7'b0,
                             pick_int_src(), pick_int_src(), f3, pick_int_dst(),
                             ($urandom_range(3) == 0 && (f3 == 3'b000 || f3 == 3'b001 || f3 == 3'b101)) ?
                             7'b0111011 : 7'b0110011);
              end
              default: insn = {20'($urandom()), pick_int_dst(), ($urandom_range(1) != 0) ?
                               7'b0110111 : 7'b0010111};
            endcase
          end
          1: begin
            skip = $urandom_range(4);
            case ($urandom_range(5))
              0: insn = enc_j(21'(4 * (skip + 1)), pick_int_dst());
              1: begin
                // auipc and jalr over the skipped words
                image.write32(pc, {20'b0, LINK_REG, 7'b0010111});
                pc += 4;
                n++;
                insn = enc_i(12'(4 * (skip + 1) + 4), LINK_REG, 3'b000, pick_int_dst(), 7'b1100111);
              end
              default: begin
                f3 = 3'($urandom_range(7));
                if (f3 == 3'b010 || f3 == 3'b011) f3 = 3'b000;
                insn = enc_b(13'(4 * (skip + 1)), pick_int_src(), pick_int_src(), f3);
              end
            endcase
            image.write32(pc, insn);
            pc += 4;
            for (int unsigned k = 0; k < skip; k++) begin
              image.write32(pc, enc_i(12'($urandom()), pick_int_src(), 3'b000, pick_int_dst(),
                                      7'b0010011));
              pc += 4;
            end
            continue;
          end
          2: begin
            f3 = 3'($urandom_range(3));
            insn = enc_r(7'b0000001, pick_int_src(), pick_int_src(), f3, pick_int_dst(),
                         (f3 == 3'b000 && $urandom_range(1) == 0) ? 7'b0111011 : 7'b0110011);
          end
          3: begin
            f3 = 3'($urandom_range(4, 7));
            insn = enc_r(7'b0000001, pick_int_src(), pick_int_src(), f3, pick_int_dst(),
                         ($urandom_range(2) == 0) ? 7'b0111011 : 7'b0110011);
          end
          4: begin
            case ($urandom_range(2))
              0: insn = enc_r(7'b1111001, 5'd0, pick_int_src(), 3'b000, pick_fp_dst(), 7'b1010011);
              1: insn = enc_r(7'b1101001, 5'd2, pick_int_src(), 3'b111, pick_fp_dst(), 7'b1010011);
              default: insn = enc_r(7'b1101001, 5'd0, pick_int_src(), 3'b000, pick_fp_dst(),
                                    7'b1010011);
            endcase
          end
          5: begin
            f3 = 3'($urandom_range(6));
            offset = 12'($urandom_range(255) * 8);
            if ($urandom_range(3) == 0) begin
              insn = enc_i(offset, BASE_REG, 3'b011, pick_fp_dst(), 7'b0000111);
            end else begin
              insn = enc_i(offset, BASE_REG, f3, pick_int_dst(), 7'b0000011);
            end
          end
          6: begin
            f3 = 3'($urandom_range(3));
            offset = 12'($urandom_range(255) * 8);
            if ($urandom_range(3) == 0) begin
              insn = enc_s(offset, pick_fp_src(), BASE_REG, 3'b011, 7'b0100111);
            end else begin
              insn = enc_s(offset, pick_int_src(), BASE_REG, f3, 7'b0100011);
            end
          end
          7: begin
            case ($urandom_range(7))
              0: insn = enc_r(7'b0000001, pick_fp_src(), pick_fp_src(), 3'b111, pick_fp_dst(),
                              7'b1010011);
              1: insn = enc_r(7'b0000101, pick_fp_src(), pick_fp_src(), 3'b000, pick_fp_dst(),
                              7'b1010011);
              2: insn = enc_r(7'b0001001, pick_fp_src(), pick_fp_src(), 3'b111, pick_fp_dst(),
                              7'b1010011);
              3: insn = enc_r(7'b1010001, pick_fp_src(), pick_fp_src(), 3'($urandom_range(2)),
                              pick_int_dst(), 7'b1010011);
              4: insn = enc_r(7'b0010001, pick_fp_src(), pick_fp_src(), 3'($urandom_range(2)),
                              pick_fp_dst(), 7'b1010011);
              5: insn = enc_r(7'b1110001, 5'd0, pick_fp_src(), 3'b000, pick_int_dst(), 7'b1010011);
              default: insn = enc_r(7'b1100001, ($urandom_range(1) != 0) ? 5'd2 : 5'd0,
                                    pick_fp_src(), 3'b001, pick_int_dst(), 7'b1010011);
            endcase
          end
          8: begin
            if ($urandom_range(3) == 0) begin
              insn = enc_r(7'b0101101, 5'd0, pick_fp_src(), 3'b000, pick_fp_dst(), 7'b1010011);
            end else begin
              insn = enc_r(7'b0001101, pick_fp_src(), pick_fp_src(), 3'b111, pick_fp_dst(),
                           7'b1010011);
            end
          end
          default: insn = 32'h0ff0_000f;  // fence
        endcase
        image.write32(pc, insn);
        pc += 4;
      end

      // Exit
      image.write32(pc, enc_i(12'd93, 5'd0, 3'b000, 5'd17, 7'b0010011));
      image.write32(pc + 4, 32'h0000_0073);
      return MEM_BASE;
    endfunction
  endclass

  // INDEPENDENT STREAMS
  // Sources read x1 to x9 and f0 to f9, which the body never writes, so no micro-op waits for
  // another. Loads and stores use disjoint halves of the data area to avoid order violations.
  // Branches are conditional with an offset of 4, so both directions reach the next word.
  class stream_image;
    tb_memory image;
    int unsigned length;
    int unsigned branch_pct;

    localparam logic [4:0] BASE_REG = 5'd31;

    function new(input tb_memory mem, input int unsigned count, input int unsigned branch_share);
      image = mem;
      length = count;
      branch_pct = branch_share;
    endfunction

    function logic [4:0] int_src();
      return 5'($urandom_range(9, 1));
    endfunction

    function logic [4:0] fp_src();
      return 5'($urandom_range(9));
    endfunction

    function logic [4:0] int_dst();
      return 5'($urandom_range(29, 10));
    endfunction

    function logic [4:0] fp_dst();
      return 5'($urandom_range(31, 10));
    endfunction

    function logic [63:0] build();
      logic [63:0] pc;
      logic [31:0] insn;
      logic [31:0] word;
      logic [2:0] f3;
      int unsigned draw;
      pc = MEM_BASE;

      // Prologue
      image.write32(pc, {RANDOM_DATA[31:12], BASE_REG, 7'b0110111});
      pc += 4;
      for (int r = 1; r < 31; r++) begin
        word = $urandom();
        image.write32(pc, {word[31:12], 5'(r), 7'b0110111});
        image.write32(pc + 4, enc_i(word[11:0], 5'(r), 3'b000, 5'(r), 7'b0011011));
        pc += 8;
      end
      for (int r = 0; r < 32; r++) begin
        image.write32(pc, enc_r(7'b1101001, 5'd2, 5'($urandom_range(1, 29)), 3'b111, 5'(r),
                                7'b1010011));
        pc += 4;
      end
      for (int i = 0; i < 1024; i++) begin
        image.write64(RANDOM_DATA + 64'(8 * i), {$urandom(), $urandom()});
      end

      // Body, weights ALU 30, MUL 5, I2F 5, LOAD 25, STORE 10, FP 25 outside the branches
      for (int unsigned n = 0; n < length; n++) begin
        if ($urandom_range(99) < branch_pct) begin
          f3 = 3'($urandom_range(7));
          if (f3 == 3'b010 || f3 == 3'b011) f3 = 3'b001;
          insn = enc_b(13'd4, int_src(), int_src(), f3);
        end else begin
          draw = $urandom_range(99);
          if (draw < 30) begin
            if ($urandom_range(1) != 0) begin
              insn = enc_i(12'($urandom()), int_src(), 3'b000, int_dst(), 7'b0010011);
            end else begin
              insn = enc_r(7'b0, int_src(), int_src(), 3'($urandom_range(7)) & 3'b110, int_dst(),
                           7'b0110011);
            end
          end else if (draw < 35) begin
            insn = enc_r(7'b0000001, int_src(), int_src(), 3'b000, int_dst(), 7'b0110011);
          end else if (draw < 40) begin
            insn = enc_r(7'b1111001, 5'd0, int_src(), 3'b000, fp_dst(), 7'b1010011);
          end else if (draw < 65) begin
            if ($urandom_range(3) == 0) begin
              insn = enc_i(12'($urandom_range(127) * 8), BASE_REG, 3'b011, fp_dst(), 7'b0000111);
            end else begin
              insn = enc_i(12'($urandom_range(127) * 8), BASE_REG, 3'($urandom_range(6)), int_dst(),
                           7'b0000011);
            end
          end else if (draw < 75) begin
            if ($urandom_range(3) == 0) begin
              insn = enc_s(12'(1024 + $urandom_range(127) * 8), fp_src(), BASE_REG, 3'b011,
                           7'b0100111);
            end else begin
              insn = enc_s(12'(1024 + $urandom_range(127) * 8), int_src(), BASE_REG,
                           3'($urandom_range(3)), 7'b0100011);
            end
          end else begin
            case ($urandom_range(3))
              0: insn = enc_r(7'b0000001, fp_src(), fp_src(), 3'b111, fp_dst(), 7'b1010011);
              1: insn = enc_r(7'b0000101, fp_src(), fp_src(), 3'b000, fp_dst(), 7'b1010011);
              2: insn = enc_r(7'b0001001, fp_src(), fp_src(), 3'b111, fp_dst(), 7'b1010011);
              default: insn = enc_r(7'b1010001, fp_src(), fp_src(), 3'($urandom_range(2)),
                                    int_dst(), 7'b1010011);
            endcase
          end
        end
        image.write32(pc, insn);
        pc += 4;
      end

      // Exit
      image.write32(pc, enc_i(12'd93, 5'd0, 3'b000, 5'd17, 7'b0010011));
      image.write32(pc + 4, 32'h0000_0073);
      return MEM_BASE;
    endfunction
  endclass

  // WRONG-PATH LOAD CHAINS
  // Blocks of pointer loads, loads through them and their dependents, each ended by a forward
  // branch whose skipped words hold more of the same, so that either direction of a mispredict
  // runs into loads. The first 2 KiB of the data area hold pointers into its first kilobyte, so a
  // load through a pointer register at an offset below 1 KiB reads another pointer. Stores go to
  // the upper 4 KiB, away from every load, to avoid order violations.
  class load_chain_image;
    tb_memory image;
    int unsigned blocks;
    int unsigned slow_branch_pct;  // branches on a loaded value rather than a prologue constant
    logic [4:0] pointers[$];  // loaded pointers, newest last
    logic [4:0] values[$];  // load results and their dependents, newest last

    localparam logic [4:0] BASE_REG = 5'd31;
    localparam logic [4:0] STORE_REG = 5'd30;  // upper half of the data area
    localparam int unsigned POINTER_REGS = 8;  // x10 to x17
    localparam int unsigned VALUE_REGS = 12;  // x18 to x29

    function new(input tb_memory mem, input int unsigned count, input int unsigned slow_pct);
      image = mem;
      blocks = count;
      slow_branch_pct = slow_pct;
    endfunction

    function logic [11:0] pointer_offset();
      return 12'($urandom_range(127) * 8);
    endfunction

    function logic [4:0] constant_reg();
      return 5'($urandom_range(9, 1));
    endfunction

    function logic [4:0] recent(ref logic [4:0] regs[$]);
      int unsigned back;
      back = $urandom_range((regs.size() < 3) ? regs.size() - 1 : 2);
      return regs[regs.size()-1-back];
    endfunction

    function logic [4:0] next_pointer();
      logic [4:0] rd;
      rd = 5'(10 + $urandom_range(POINTER_REGS - 1));
      pointers.push_back(rd);
      if (pointers.size() > 4) void'(pointers.pop_front());
      return rd;
    endfunction

    function logic [4:0] next_value();
      logic [4:0] rd;
      rd = 5'(18 + $urandom_range(VALUE_REGS - 1));
      values.push_back(rd);
      if (values.size() > 4) void'(values.pop_front());
      return rd;
    endfunction

    function void put(ref logic [63:0] pc, input logic [31:0] insn);
      image.write32(pc, insn);
      pc += 4;
    endfunction

    // One step of a chain: a pointer load, a load through a pointer, or a dependent of a value.
    // Loads are kept to about a third, so that the load ids do not run out before the registers.
    function void chain_step(ref logic [63:0] pc, input logic load_only);
      logic [4:0] base;
      logic [4:0] source;
      case (load_only ? $urandom_range(2) : $urandom_range(11))
        0: begin
          base = ($urandom_range(2) == 0) ? BASE_REG : recent(pointers);
          put(pc, enc_i(pointer_offset(), base, 3'b011, next_pointer(), 7'b0000011));
        end
        1, 2: begin
          base = recent(pointers);
          if ($urandom_range(4) == 0) begin
            put(pc, enc_i(pointer_offset(), base, 3'b011, 5'(10 + $urandom_range(21)), 7'b0000111));
          end else begin
            put(pc, enc_i(pointer_offset(), base, 3'($urandom_range(6)), next_value(), 7'b0000011));
          end
        end
        3, 4, 5, 6: begin
          source = recent(values);
          put(pc, enc_r(($urandom_range(1) != 0) ? 7'b0100000 : 7'b0, constant_reg(), source, 3'b000,
                        next_value(), 7'b0110011));
        end
        7, 8, 9: begin
          source = recent(values);
          put(pc, enc_i(12'($urandom()), source, 3'b100, next_value(), 7'b0010011));
        end
        10: begin
          source = recent(values);
          put(pc, enc_r(7'b0000001, recent(values), source, 3'b000, next_value(), 7'b0110011));
        end
        default: begin
          put(pc, enc_s(12'($urandom_range(255) * 8), recent(values), STORE_REG, 3'b011, 7'b0100011));
        end
      endcase
    endfunction

    function logic [63:0] build();
      logic [63:0] pc;
      logic [31:0] word;
      logic [2:0] f3;
      logic [4:0] left;
      int unsigned skip;
      pc = MEM_BASE;

      // Prologue: constants, FP registers, then pointers and values loaded from the area
      put(pc, {RANDOM_DATA[31:12], BASE_REG, 7'b0110111});
      for (int r = 1; r < 31; r++) begin
        word = $urandom();
        put(pc, {word[31:12], 5'(r), 7'b0110111});
        put(pc, enc_i(word[11:0], 5'(r), 3'b000, 5'(r), 7'b0011011));
      end
      put(pc, {RANDOM_DATA[31:12] + 20'd1, STORE_REG, 7'b0110111});
      for (int r = 0; r < 32; r++) begin
        put(pc, enc_r(7'b1101001, 5'd2, 5'($urandom_range(1, 29)), 3'b111, 5'(r), 7'b1010011));
      end
      for (int r = 0; r < POINTER_REGS; r++) begin
        put(pc, enc_i(pointer_offset(), BASE_REG, 3'b011, 5'(10 + r), 7'b0000011));
        pointers.push_back(5'(10 + r));
      end
      for (int r = 0; r < VALUE_REGS; r++) begin
        put(pc, enc_i(pointer_offset(), 5'(10 + r % POINTER_REGS), 3'b011, 5'(18 + r), 7'b0000011));
        values.push_back(5'(18 + r));
      end
      for (int i = 0; i < 256; i++) begin
        image.write64(RANDOM_DATA + 64'(8 * i), RANDOM_DATA + 64'(8 * $urandom_range(127)));
      end
      for (int i = 256; i < 1024; i++) begin
        image.write64(RANDOM_DATA + 64'(8 * i), {$urandom(), $urandom()});
      end

      // Blocks
      // Both directions of each branch start with a load
      for (int unsigned n = 0; n < blocks; n++) begin
        chain_step(pc, 1'b1);
        repeat ($urandom_range(6, 2)) chain_step(pc, 1'b0);
        left = ($urandom_range(99) < slow_branch_pct) ? recent(values) : constant_reg();
        f3 = 3'($urandom_range(7));
        if (f3 == 3'b010 || f3 == 3'b011) f3 = 3'b001;
        skip = $urandom_range(6, 2);
        put(pc, enc_b(13'(4 * (skip + 1)), constant_reg(), left, f3));
        chain_step(pc, 1'b1);
        repeat (skip - 1) chain_step(pc, 1'b0);
      end

      // Exit
      put(pc, enc_i(12'd93, 5'd0, 3'b000, 5'd17, 7'b0010011));
      put(pc, 32'h0000_0073);
      return MEM_BASE;
    endfunction
  endclass

  // DIRECTED IMAGES
  // Short programs around one event, each ending in an exit call.
  function automatic logic [63:0] build_directed(input tb_memory image, input string name);
    logic [31:0] code[$];
    logic [63:0] pc;
    code.push_back({RANDOM_DATA[31:12], 5'd31, 7'b0110111});  // lui x31, data
    code.push_back(enc_i(12'd5, 5'd0, 3'b000, 5'd1, 7'b0010011));  // addi x1, x0, 5
    code.push_back(enc_i(12'd1, 5'd1, 3'b000, 5'd2, 7'b0010011));  // addi x2, x1, 1
    code.push_back(enc_s(12'd0, 5'd2, 5'd31, 3'b011, 7'b0100011));  // sd x2, 0(x31)
    code.push_back(enc_i(12'd0, 5'd31, 3'b011, 5'd7, 7'b0000011));  // ld x7, 0(x31)
    case (name)
      "fault_load": begin
        // Access fault in the middle of a group of independent micro-ops
        code.push_back(enc_i(12'd3, 5'd2, 3'b000, 5'd4, 7'b0010011));
        code.push_back(enc_i(12'd0, 5'd0, 3'b011, 5'd3, 7'b0000011));  // ld x3, 0(x0)
        code.push_back(enc_i(12'd1, 5'd4, 3'b000, 5'd5, 7'b0010011));
        code.push_back(enc_r(7'b0, 5'd5, 5'd4, 3'b000, 5'd6, 7'b0110011));
        code.push_back(enc_s(12'd8, 5'd6, 5'd31, 3'b011, 7'b0100011));
      end
      "misaligned_load": begin
        code.push_back(enc_i(12'd3, 5'd2, 3'b000, 5'd4, 7'b0010011));
        code.push_back(enc_i(12'd2, 5'd31, 3'b010, 5'd3, 7'b0000011));  // lw x3, 2(x31)
        code.push_back(enc_i(12'd1, 5'd3, 3'b000, 5'd5, 7'b0010011));
        code.push_back(enc_s(12'd8, 5'd5, 5'd31, 3'b011, 7'b0100011));
      end
      "fault_store": begin
        code.push_back(enc_i(12'd3, 5'd2, 3'b000, 5'd4, 7'b0010011));
        code.push_back(enc_s(12'd4, 5'd4, 5'd31, 3'b011, 7'b0100011));  // sd x4, 4(x31)
        code.push_back(enc_i(12'd1, 5'd4, 3'b000, 5'd5, 7'b0010011));
        code.push_back(enc_s(12'd8, 5'd5, 5'd31, 3'b011, 7'b0100011));
      end
      "fetch_fault": begin
        // Jump below memory, with independent work on both sides
        code.push_back(enc_i(12'h100, 5'd0, 3'b000, 5'd5, 7'b0010011));  // addi x5, x0, 0x100
        code.push_back(enc_i(12'd3, 5'd2, 3'b000, 5'd4, 7'b0010011));
        code.push_back(enc_i(12'd0, 5'd5, 3'b000, 5'd0, 7'b1100111));  // jalr x0, 0(x5)
        code.push_back(enc_i(12'd1, 5'd4, 3'b000, 5'd6, 7'b0010011));
      end
      "illegal": begin
        code.push_back(enc_i(12'd3, 5'd2, 3'b000, 5'd4, 7'b0010011));
        code.push_back(32'hffff_ffff);
        code.push_back(enc_i(12'd1, 5'd4, 3'b000, 5'd5, 7'b0010011));
        code.push_back(enc_s(12'd8, 5'd5, 5'd31, 3'b011, 7'b0100011));
      end
      "ebreak": begin
        code.push_back(enc_i(12'd3, 5'd2, 3'b000, 5'd4, 7'b0010011));
        code.push_back(32'h0010_0073);
        code.push_back(enc_i(12'd1, 5'd4, 3'b000, 5'd5, 7'b0010011));
        code.push_back(enc_s(12'd8, 5'd5, 5'd31, 3'b011, 7'b0100011));
      end
      default: begin
        // Exit call with younger micro-ops behind it in the same group
        code.push_back(enc_i(12'd93, 5'd0, 3'b000, 5'd17, 7'b0010011));
        code.push_back(32'h0000_0073);
        code.push_back(enc_i(12'd1, 5'd1, 3'b000, 5'd1, 7'b0010011));
        code.push_back(enc_s(12'd8, 5'd1, 5'd31, 3'b011, 7'b0100011));
      end
    endcase
    code.push_back(enc_i(12'd93, 5'd0, 3'b000, 5'd17, 7'b0010011));
    code.push_back(32'h0000_0073);
    pc = MEM_BASE;
    foreach (code[i]) begin
      image.write32(pc, code[i]);
      pc += 4;
    end
    image.write64(RANDOM_DATA, 64'h0123_4567_89ab_cdef);
    return MEM_BASE;
  endfunction

  // SCENARIO IMAGES
  // Straight-line programs for the directed tests, built per thread. Every load of the held
  // episodes reads the data area through x31 at an offset that names its episode, so that the
  // scenario driver can find it among the LSU's held fills by address.
  localparam int unsigned SCENARIO_ROUNDS = 12;
  localparam int unsigned DOUBLE_ROUNDS = 36;  // about half pair up, as steering puts both branches on one port
  localparam int unsigned FLUSH_EPISODES = 24;
  localparam int unsigned ROB_FILL_EPISODES = 6;
  localparam int unsigned ROB_FILL_LENGTH = 300;  // micro-ops behind each held load
  localparam int unsigned QUEUE_FILL_WRONG = 40;  // wrong-path multiplies behind a held load
  localparam int unsigned QUEUE_FILL_AHEAD = 12;  // multiplies on the same load ahead of the branch
  localparam int unsigned QUEUE_FILL_GAP = 12;  // fences between them and the branch
  localparam int unsigned QUEUE_FILL_OFFSET = 1024;  // data offset of the loads held until after R
  localparam int unsigned TIMING_ALU_CHAIN = 48;
  localparam int unsigned TIMING_LOAD_CHAIN = 24;
  localparam int unsigned TIMING_MUL_CHAIN = 16;
  localparam int unsigned TIMING_CROSS_ROUNDS = 8;  // integer to FP, FP, FP to integer, ALU
  localparam int unsigned TIMING_DIV_ROUNDS = 6;
  localparam int unsigned TIMING_FDIV_ROUNDS = 4;
  localparam int unsigned TIMING_TAIL_FENCES = 320;
  localparam logic [63:0] TIMING_NODES = RANDOM_DATA + 64'h400;
  localparam logic [63:0] QUEUE_FILL_SINK = MEM_BASE + 64'h8000;
  localparam int unsigned CKPT_EPISODES = 3;
  localparam int unsigned CKPT_BRANCHES = 36;  // more than one thread's checkpoints
  localparam int unsigned CKPT_MIDDLE = 5;  // the branch that resolves first
  localparam int unsigned CKPT_STRIDE = 512;  // data bytes of an episode
  localparam int unsigned REFETCH_EPISODES = 24;
  localparam int unsigned STREAM_ALU_LENGTH = 6000;  // ALU stream of the threads beside a recovery
  localparam int unsigned REGS_HELD_WRONG = 124;  // wrong-path destinations, with the load and branch a full queue of 128
  localparam int unsigned CKPT_HELD_WRONG = 40;  // wrong-path branches, more than a thread may hold
  localparam int unsigned WAKE_EPISODES = 40;
  localparam int unsigned MEM_FILL_EPISODES = 8;
  localparam int unsigned MEM_FILL_DEPENDENTS = 44;  // loads and stores on one held load, more than the memory queue
  localparam int unsigned MEM_FILL_POINTER = 12'h400;  // data offset that the held load returns
  localparam logic [63:0] WRONG_PATH_AREA = MEM_BASE + 64'h1_0000;
  localparam int unsigned POOL_HELD_STREAM = 40;  // destinations between the blocking load and the branch, one thread
  localparam int unsigned CAP_HELD_STREAM = 16;  // the same under a cap of 48
  localparam int unsigned HELD_WRONG = 240;  // wrong-path destinations, more than the free pool
  localparam int unsigned FENCE_GROUPS = 40;  // FP square roots of each thread beside the capped thread
  localparam int unsigned FENCE_GROUP_LENGTH = 60;  // fences behind each
  localparam int unsigned COMMIT_KILL_EPISODES = 24;
  localparam int unsigned COMMIT_KILL_RUN = 30;  // completed micro-ops between the load and its branch
  localparam int unsigned COMMIT_KILL_PAIR_RUN = 40;  // the same in the held rounds, where two threads share commit
  localparam int unsigned COMMIT_KILL_POINTER = 12'h800;  // data offset that each episode's load returns

  // Marks left by the builders for the scenario driver
  logic [63:0] timing_alu_first;
  logic [63:0] timing_load_first;  // pc of the first load of the pointer chase
  logic [63:0] timing_mul_first;
  logic [63:0] timing_cross_first;
  logic [63:0] timing_div_first;
  logic [63:0] timing_fdiv_first;
  logic [63:0] flush_addi_pc[NUM_THREADS][$];  // first of the two addi of each flush episode
  logic [63:0] ckpt_first_branch[CKPT_EPISODES];  // oldest branch of each checkpoint episode
  bit mispredict_at[NUM_THREADS][logic [63:0]];  // branches the front end always mispredicts
  logic [63:0] wake_producer_pc[WAKE_EPISODES];
  logic [63:0] wake_consumer_pc[WAKE_EPISODES];

  function automatic logic [31:0] insn_addi(input logic [4:0] rd, input logic [4:0] rs1,
                                             input logic [11:0] imm);
    return enc_i(imm, rs1, 3'b000, rd, 7'b0010011);
  endfunction

  function automatic logic [31:0] insn_ld(input logic [4:0] rd, input logic [4:0] rs1,
                                           input logic [11:0] imm);
    return enc_i(imm, rs1, 3'b011, rd, 7'b0000011);
  endfunction

  function automatic logic [31:0] insn_fld(input logic [4:0] rd, input logic [4:0] rs1,
                                            input logic [11:0] imm);
    return enc_i(imm, rs1, 3'b011, rd, 7'b0000111);
  endfunction

  function automatic logic [31:0] insn_sd(input logic [4:0] rs2, input logic [4:0] rs1,
                                           input logic [11:0] imm);
    return enc_s(imm, rs2, rs1, 3'b011, 7'b0100011);
  endfunction

  function automatic logic [31:0] insn_muldiv(input logic [2:0] f3, input logic [4:0] rd,
                                               input logic [4:0] rs1, input logic [4:0] rs2);
    return enc_r(7'b0000001, rs2, rs1, f3, rd, 7'b0110011);
  endfunction

  function automatic logic [31:0] insn_fmv_x_d(input logic [4:0] rd, input logic [4:0] rs1);
    return enc_r(7'b1110001, 5'd0, rs1, 3'b000, rd, 7'b1010011);
  endfunction

  // LIMIT ROUNDS
  // Each round of the limit scenarios holds one resource of the bound threads at its limit
  // behind a mispredicted branch. The kinds come from +LIMITS in turn, +LIMIT_ROUNDS rounds each.
  typedef enum int {
    LIMIT_ROB,
    LIMIT_LQ,
    LIMIT_SQ,
    LIMIT_IQ_A,
    LIMIT_IQ_B,
    LIMIT_IQ_MEM,
    LIMIT_IQ_FP,
    LIMIT_INT,
    LIMIT_FP,
    LIMIT_CKPT
  } limit_e;
  localparam int unsigned LIMIT_KINDS = 10;
  localparam int unsigned LIMIT_WRONG = 300;  // wrong-path micro-ops of a kind, past every limit
  localparam int unsigned LIMIT_CORRECT = 6;
  localparam int unsigned LIMIT_STREAM_PER_ROUND = 250;  // ALU micro-ops of the other threads
  localparam logic [63:0] LIMIT_POINTER = RANDOM_DATA + 64'h400;  // loads from here on are not held
  localparam logic [63:0] LIMIT_AREA_STRIDE = 64'h800;

  limit_e limit_order[$];
  int unsigned limit_rounds = 0;

  function automatic logic limit_named(input string name, output limit_e kind);
    case (name)
      "rob": kind = LIMIT_ROB;
      "lq": kind = LIMIT_LQ;
      "sq": kind = LIMIT_SQ;
      "iq_a": kind = LIMIT_IQ_A;
      "iq_b": kind = LIMIT_IQ_B;
      "iq_mem": kind = LIMIT_IQ_MEM;
      "iq_fp": kind = LIMIT_IQ_FP;
      "int": kind = LIMIT_INT;
      "fp": kind = LIMIT_FP;
      "ckpt": kind = LIMIT_CKPT;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function automatic void limit_setup();
    string list;
    string word;
    limit_e kind;
    int unsigned per_kind;
    int start;
    if (limit_order.size() != 0) return;
    if (!$value$plusargs("LIMITS=%s", list)) $fatal(1, "the limit scenario needs +LIMITS");
    if (!$value$plusargs("LIMIT_ROUNDS=%d", per_kind)) per_kind = 3;
    start = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i < list.len() && list[i] != ",") continue;
      word = list.substr(start, i - 1);
      if (!limit_named(word, kind)) $fatal(1, "unknown limit %s in +LIMITS", word);
      limit_order.push_back(kind);
      start = i + 1;
    end
    limit_rounds = per_kind * limit_order.size();
    if (limit_rounds > 60) $fatal(1, "%0d limit rounds, at most 60 fit the data area", limit_rounds);
  endfunction

  function automatic limit_e limit_of_round(input int unsigned round);
    return limit_order[round % limit_order.size()];
  endfunction

  function automatic int unsigned limit_threads();
    string name;
    if (!$value$plusargs("MODE=%s", name)) name = "smt1";
    if (name == "smt4" && NUM_THREADS >= 4) return 4;
    if (name == "smt4" || name == "smt2") return 2;
    return 1;
  endfunction

  // Reset values of the caps are the whole resource
  function automatic int unsigned limit_cap(input limit_e kind);
    int unsigned value;
    string name;
    case (kind)
      LIMIT_IQ_A: name = "CAP_IQ_A";
      LIMIT_IQ_B: name = "CAP_IQ_B";
      LIMIT_IQ_MEM: name = "CAP_IQ_MEM";
      LIMIT_IQ_FP: name = "CAP_IQ_FP";
      LIMIT_INT: name = "CAP_INT_REG";
      LIMIT_FP: name = "CAP_FP_REG";
      LIMIT_CKPT: name = "CAP_CKPT";
      default: return 1 << 16;
    endcase
    if (!$value$plusargs({name, "=%d"}, value) || value == 0) value = 1 << 16;
    return value;
  endfunction

  // Entries, ids or registers that the threads share or split
  function automatic int unsigned limit_total(input limit_e kind);
    case (kind)
      LIMIT_ROB: return ROB_ENTRIES;
      LIMIT_LQ: return LQ_IDS;
      LIMIT_SQ: return SQ_IDS;
      LIMIT_IQ_A, LIMIT_IQ_B: return INT_IQ_ENTRIES;
      LIMIT_IQ_MEM: return MEM_IQ_ENTRIES;
      LIMIT_IQ_FP: return FP_IQ_ENTRIES;
      LIMIT_INT: return INT_PREGS - ARCH_REGS * NUM_THREADS;
      LIMIT_FP: return FP_PREGS - ARCH_REGS * NUM_THREADS;
      default: return CHECKPOINTS;
    endcase
  endfunction

  // Split by mode rather than shared
  function automatic logic limit_split(input limit_e kind);
    return kind inside {LIMIT_ROB, LIMIT_LQ, LIMIT_SQ};
  endfunction

  function automatic int unsigned limit_reserve(input limit_e kind);
    case (kind)
      LIMIT_INT, LIMIT_FP: return REG_RESERVE;
      LIMIT_CKPT: return CKPT_RESERVE;
      default: return IQ_RESERVE;
    endcase
  endfunction

  // What one thread may hold while every other active thread holds at most its reserve
  function automatic int unsigned limit_static(input limit_e kind, input int unsigned threads);
    int unsigned share;
    if (limit_split(kind)) return limit_total(kind) / threads;
    share = limit_total(kind) - limit_reserve(kind) * (threads - 1);
    return (limit_cap(kind) < share) ? limit_cap(kind) : share;
  endfunction

  // Of the kind, what the two loads and the branch of a round hold themselves
  function automatic int unsigned limit_own_use(input limit_e kind);
    case (kind)
      LIMIT_ROB: return 3;
      LIMIT_LQ, LIMIT_INT: return 2;
      LIMIT_CKPT: return 1;
      default: return 0;
    endcase
  endfunction

  typedef enum {WRONG_DESTINATIONS, WRONG_BRANCHES, WRONG_FENCES, WRONG_KILL_CHAIN} wrong_kind_e;

  class scenario_image;
    tb_memory image;
    logic [63:0] pc;
    int unsigned tid;

    function new(input tb_memory mem, input int unsigned thread = 0);
      image = mem;
      pc = MEM_BASE;
      tid = thread;
    endfunction

    // Conditional branch that the front end mispredicts whenever it is on the correct path
    function void put_mispredicted(input logic [31:0] insn);
      mispredict_at[tid][pc] = 1'b1;
      put(insn);
    endfunction

    // Independent ALU micro-ops with integer destinations, x1 to x28 in turn
    function void alu_stream(input int unsigned count);
      for (int unsigned i = 0; i < count; i++) put(insn_addi(5'(1 + i % 28), 5'(1 + i % 28), 12'd1));
    endfunction

    // Integer destinations spread over the ALU, load and FP ports, so that two such threads
    // together can take six a cycle and still leave every port below its rate. Its loads must hit.
    function void int_stream(input int unsigned count);
      for (int unsigned i = 0; i < count; i++) begin
        case (i % 4)
          1: put(insn_ld(5'(1 + i % 28), 5'd31, 12'(8 * (i % 64))));
          3: put(insn_fmv_x_d(5'(1 + i % 28), 5'(i % 32)));
          default: put(insn_addi(5'(1 + i % 28), 5'(1 + i % 28), 12'd1));
        endcase
      end
    endfunction

    function void put(input logic [31:0] insn);
      image.write32(pc, insn);
      pc += 4;
    endfunction

    // x31 holds the data base, every other register a small known value
    function void prologue();
      put({RANDOM_DATA[31:12], 5'd31, 7'b0110111});
      for (int r = 1; r < 31; r++) put(insn_addi(5'(r), 5'd0, 12'(r)));
      for (int r = 0; r < 32; r++) put(enc_r(7'b1111001, 5'd0, 5'd0, 3'b000, 5'(r), 7'b1010011));
    endfunction

    function void epilogue();
      put(insn_addi(5'd17, 5'd0, 12'd93));
      put(32'h0000_0073);
    endfunction

    function void data(input int unsigned offset, input logic [63:0] value);
      image.write64(RANDOM_DATA + 64'(offset), value);
    endfunction

    // Mispredicted branch behind a held integer load, taken over two wrong-path words
    function void branch_on_load(input int unsigned k);
      data(8 * k, 64'd1);
      put(insn_ld(5'd5, 5'd31, 12'(8 * k)));
      put(enc_b(13'd12, 5'd0, 5'd5, 3'b001));  // bne x5, x0, +12
      put(insn_addi(5'd6, 5'd6, 12'd1));
      put(insn_addi(5'd7, 5'd7, 12'd1));
    endfunction

    // The same behind a held FP load, through an FP-to-integer move
    function void branch_on_fp_load(input int unsigned k);
      data(8 * k, 64'd1);
      put(insn_fld(5'd5, 5'd31, 12'(8 * k)));
      put(insn_fmv_x_d(5'd5, 5'd5));
      put(enc_b(13'd12, 5'd0, 5'd5, 3'b001));
      put(insn_addi(5'd6, 5'd6, 12'd1));
      put(insn_addi(5'd7, 5'd7, 12'd1));
    endfunction

    // Access fault on the address that a held load returns
    function void fault_on_load(input int unsigned k);
      data(8 * k, 64'd0);
      put(insn_ld(5'd5, 5'd31, 12'(8 * k)));
      put(insn_ld(5'd6, 5'd5, 12'd0));
      put(insn_addi(5'd7, 5'd7, 12'd1));
    endfunction

    // Older branch B1 on a held load; on its wrong path a younger branch B2 on another held
    // load, always taken against the static prediction
    function void nested_branches(input int unsigned k);
      data(16 * k, 64'd1);
      data(16 * k + 8, 64'd2);
      put(insn_ld(5'd5, 5'd31, 12'(16 * k)));
      put(enc_b(13'd20, 5'd0, 5'd5, 3'b001));  // B1: bne x5, x0, +20
      put(insn_ld(5'd6, 5'd31, 12'(16 * k + 8)));
      put(enc_b(13'd8, 5'd6, 5'd6, 3'b000));  // B2: beq x6, x6, +8
      put(insn_addi(5'd7, 5'd7, 12'd1));
      put(insn_addi(5'd8, 5'd8, 12'd1));
    endfunction

    // Mispredicted branch whose wrong path parks multiplies in queue A behind a held load. The
    // FP form keeps its fill off the integer late bus.
    function void branch_over_queue_fill(input int unsigned k, input logic fp, input int unsigned wrong);
      data(8 * k, 64'd1);
      if (fp) begin
        put(insn_fld(5'd5, 5'd31, 12'(8 * k)));
        put(insn_fmv_x_d(5'd5, 5'd5));
      end else begin
        put(insn_ld(5'd5, 5'd31, 12'(8 * k)));
      end
      put(enc_b(13'(4 * (wrong + 3)), 5'd0, 5'd5, 3'b001));
      put(insn_ld(5'd9, 5'd31, 12'(1024 + 8 * k)));
      for (int i = 0; i < wrong; i++) put(insn_muldiv(3'b000, 5'd10, 5'd9, 5'd9));

      // The wrong path ends in fences, so that it parks nothing else in the queues
      put(enc_j(21'(QUEUE_FILL_SINK - pc), 5'd0));
      put(insn_muldiv(3'b000, 5'd11, 5'd12, 5'd12));
      put(insn_addi(5'd13, 5'd11, 12'd1));
    endfunction

    // Branch on held load k, mispredicted into the shared wrong-path block. The correct path
    // starts behind the jump to that block.
    function void branch_to_wrong_block(input int unsigned k);
      data(8 * k, 64'd1);
      put(insn_ld(5'd5, 5'd31, 12'(8 * k)));
      put_mispredicted(enc_b(13'd8, 5'd0, 5'd5, 3'b001));  // bne x5, x0, +8
      put(enc_j(21'(WRONG_PATH_AREA - pc), 5'd0));
    endfunction

    // Wrong-path block, of destinations or branches behind a held load that is never released,
    // or of fences that take no register, so that only the kill ends it
    function void wrong_block(input wrong_kind_e kind);
      logic [63:0] resume_pc;
      resume_pc = pc;
      pc = WRONG_PATH_AREA;
      data(2048, 64'd1);
      case (kind)
        WRONG_DESTINATIONS: begin
          put(insn_ld(5'd9, 5'd31, 12'd2048));
          for (int unsigned i = 0; i < REGS_HELD_WRONG; i++) put(insn_addi(5'(6 + i % 24), 5'd0, 12'(i)));
        end
        WRONG_BRANCHES: begin
          put(insn_ld(5'd9, 5'd31, 12'd2048));
          for (int unsigned i = 0; i < CKPT_HELD_WRONG; i++) put(enc_b(13'd4, 5'd0, 5'd9, 3'b001));  // bne x9, x0, +4
        end
        // Dependents of the branch's load, due on ports 0 to 6 and 1 from the cycle after the
        // branch resolves, which is the kill cycle
        WRONG_KILL_CHAIN: begin
          put(insn_addi(5'd6, 5'd5, 12'd8));
          put(insn_addi(5'd7, 5'd6, 12'd8));
          put(insn_ld(5'd10, 5'd6, 12'd0));
          put(insn_sd(5'd6, 5'd6, 12'd0));
          put(insn_muldiv(3'b000, 5'd8, 5'd6, 5'd6));
          repeat (ROB_ENTRIES) put(32'h0ff0_000f);
        end
        default: repeat (ROB_ENTRIES) put(32'h0ff0_000f);
      endcase
      repeat (16) put(32'h0ff0_000f);
      pc = resume_pc;
    endfunction

    // A load that blocks commit, a stream of integer destinations, then a branch on a second
    // held load that is mispredicted into a block of destinations. The correct path starts with
    // an integer destination, so that it needs a tag that only the restore gives back.
    function void branch_behind_stream(input int unsigned k, input int unsigned stream);
      data(16 * k, 64'd1);
      data(16 * k + 8, 64'(k));
      put(insn_ld(5'd9, 5'd31, 12'(16 * k + 8)));
      for (int unsigned i = 0; i < stream; i++) put(insn_addi(5'(10 + i % 16), 5'd0, 12'(i)));
      put(insn_ld(5'd5, 5'd31, 12'(16 * k)));
      put_mispredicted(enc_b(13'd8, 5'd0, 5'd5, 3'b001));  // bne x5, x0, +8
      put(enc_j(21'(WRONG_PATH_AREA - pc), 5'd0));
      for (int r = 20; r < 26; r++) put(insn_addi(5'(r), 5'd0, 12'(k)));
    endfunction

    // Independent integer destinations that only the kill ends
    function void wrong_destinations();
      logic [63:0] resume_pc;
      resume_pc = pc;
      pc = WRONG_PATH_AREA;
      for (int unsigned i = 0; i < HELD_WRONG; i++) put(insn_addi(5'(6 + i % 24), 5'd0, 12'(i)));
      repeat (16) put(32'h0ff0_000f);
      pc = resume_pc;
    endfunction

    // With slide set, odd threads wait for a divide of random latency ahead of each load, so
    // that the threads' episodes slide past each other
    function void commit_kill_episode(input int unsigned k, input logic slide, input int unsigned run,
                                     input int ecall_at);
      data(8 * k, RANDOM_DATA + 64'(COMMIT_KILL_POINTER + 8 * (k % 16)));
      if (tid % 2 == 1 && slide) begin
        put(insn_muldiv(3'b100, 5'd9, 5'd1, 5'd2));  // div x9, x1, x2, which is zero
        put(enc_r(7'b0, 5'd9, 5'd31, 3'b000, 5'd31, 7'b0110011));  // add x31, x31, x9
      end
      put(insn_ld(5'd5, 5'd31, 12'(8 * k)));
      for (int unsigned i = 0; i < run; i++) begin
        if (i == ecall_at) put(32'h0000_0073);
        put(insn_addi(5'(18 + i % 13), 5'(18 + i % 13), 12'd1));
      end
      put_mispredicted(enc_b(13'd8, 5'd0, 5'd5, 3'b001));  // bne x5, x0, +8
      put(enc_j(21'(WRONG_PATH_AREA - pc), 5'd0));
    endfunction

    // One micro-op of the kind. Queue kinds wait on x9 or f9, the round's blocking load.
    function logic [31:0] limit_insn(input limit_e kind, input int unsigned i);
      case (kind)
        LIMIT_ROB: return 32'h0ff0_000f;
        LIMIT_LQ: return insn_ld(5'd0, 5'd31, 12'(12'h400 + 8 * (i % 64)));  // no register, so that no cap binds first
        LIMIT_SQ: return insn_sd(5'd1, 5'd31, 12'(12'h600 + 8 * (i % 32)));
        LIMIT_IQ_A: return insn_muldiv(3'b000, 5'(10 + i % 16), 5'd9, 5'd9);
        LIMIT_IQ_B: return insn_muldiv(3'b100, 5'(10 + i % 16), 5'd9, 5'd9);
        LIMIT_IQ_MEM: return insn_ld(5'(10 + i % 16), 5'd9, 12'(8 * (i % 64)));
        LIMIT_IQ_FP: return enc_r(7'b0000001, 5'd9, 5'd9, 3'b000, 5'(10 + i % 16), 7'b1010011);  // fadd.d
        LIMIT_INT: return insn_addi(5'(10 + i % 16), 5'd0, 12'(i));
        LIMIT_FP: return enc_r(7'b0000001, 5'd1, 5'd1, 3'b000, 5'(10 + i % 16), 7'b1010011);
        default: return enc_b(13'd4, 5'd0, 5'd9, 3'b001);  // bne x9, x0, +4
      endcase
    endfunction

    function logic [63:0] limit_area(input limit_e kind);
      return WRONG_PATH_AREA + LIMIT_AREA_STRIDE * 64'(int'(kind));
    endfunction

    // A blocking load, the branch's load, an optional filler of the kind, and the mispredicted
    // branch into the kind's wrong-path block. The correct path starts with the kind.
    function void limit_round(input int unsigned k, input limit_e kind, input int unsigned filler);
      data(16 * k, 64'd1);
      data(16 * k + 8, LIMIT_POINTER);
      if (kind == LIMIT_IQ_FP) put(insn_fld(5'd9, 5'd31, 12'(16 * k + 8)));
      else put(insn_ld(5'd9, 5'd31, 12'(16 * k + 8)));
      put(insn_ld(5'd5, 5'd31, 12'(16 * k)));
      for (int unsigned i = 0; i < filler; i++) put(limit_insn(kind, i));
      put_mispredicted(enc_b(13'd8, 5'd0, 5'd5, 3'b001));  // bne x5, x0, +8
      put(enc_j(21'(limit_area(kind) - pc), 5'd0));
      for (int unsigned i = 0; i < LIMIT_CORRECT; i++) put(limit_insn(kind, i));
    endfunction

    function void limit_wrong_block(input limit_e kind);
      logic [63:0] resume_pc;
      resume_pc = pc;
      pc = limit_area(kind);
      for (int unsigned i = 0; i < LIMIT_WRONG; i++) put(limit_insn(kind, i));
      repeat (16) put(32'h0ff0_000f);
      pc = resume_pc;
    endfunction

    // Held load, then a consumer of it, optionally through an ALU producer
    function void wake_episode(input int unsigned k, input logic producer);
      data(8 * k, 64'(100 + k));
      put(insn_ld(5'd5, 5'd31, 12'(8 * k)));
      wake_producer_pc[k] = pc;
      if (producer) put(insn_addi(5'd6, 5'd5, 12'd1));
      wake_consumer_pc[k] = pc;
      put(insn_addi(5'd7, producer ? 5'd6 : 5'd5, 12'd3));
      put(enc_r(7'b0, 5'd7, 5'd8, 3'b000, 5'd8, 7'b0110011));  // add x8, x8, x7
    endfunction
  endclass

  // SHARING SCENARIOS
  // Checkpoint ownership across a lap of the reorder buffer, reserves against stalled threads,
  // and rename positions beside threads that can take nothing
  localparam int unsigned OWNER_ROUNDS = 8;
  localparam int unsigned OWNER_BRANCH_STREAM = 3000;  // branches of each thread beside thread 0
  localparam int unsigned RESERVE_STALLED = 120;  // dependents of the stalled threads' long load
  localparam int unsigned RESERVE_STREAM = 2000;  // independent micro-ops of the thread that asks
  localparam logic [63:0] RESERVE_POINTER = RANDOM_DATA + 64'h400;  // what the long load returns
  localparam int unsigned SOLE_ROOM_FENCES = 300;
  localparam int unsigned SOLE_ROOM_STREAM = 2400;

  logic [63:0] owner_group_pc[OWNER_ROUNDS];  // A1, first of the five-micro-op group
  logic [63:0] owner_branch_pc[OWNER_ROUNDS];  // B
  logic [63:0] owner_younger_pc[OWNER_ROUNDS];  // Y
  logic [63:0] reserve_stream_pc;  // first independent micro-op of the asking thread

  // Reorder buffer queue of one thread in the mode of +MODE
  function automatic int unsigned mode_queue_size();
    return ROB_ENTRIES / limit_threads();
  endfunction

  function automatic string reserve_kind();
    string kind;
    if (!$value$plusargs("RESERVE_KIND=%s", kind)) kind = "alu";
    return kind;
  endfunction

  // One micro-op of the reserve scenario's kind. Dependents read x1 or f1, the long load's
  // result, and independent ones read x0, x31 or f0.
  function automatic logic [31:0] reserve_insn(input string kind, input logic dependent, input int unsigned i);
    logic [4:0] source;
    source = dependent ? 5'd1 : 5'd0;
    case (kind)
      "mem": return insn_ld(5'(10 + i % 16), dependent ? 5'd1 : 5'd31, 12'(8 * (i % 64)));
      "fp": return enc_r(7'b0000001, source, source, 3'b000, 5'(10 + i % 16), 7'b1010011);  // fadd.d
      "ckpt": return enc_b(13'd4, 5'd0, source, 3'b001);  // bne, either way to the next word
      default: return insn_addi(5'(10 + i % 16), source, 12'(i));
    endcase
  endfunction

  function automatic void build_sharing(input scenario_image s, input string name, input int unsigned tid);
    int unsigned queue;
    logic [63:0] rejoin;
    s.prologue();
    case (name)
      "ckpt_owner": begin
        queue = mode_queue_size();
        if (tid != 0) begin
          repeat (OWNER_BRANCH_STREAM) s.put(enc_b(13'd4, 5'd0, 5'd0, 3'b000));  // beq x0, x0, +4
        end else begin
          // Each round is A1 to A3, H and B as one group, then M, fences and Y
          for (int unsigned k = 0; k < OWNER_ROUNDS; k++) begin
            s.data(16 * k, 64'd1);
            s.data(16 * k + 8, 64'd1);

            // The branch ahead ends its group, so that A1 opens B's group
            s.put(enc_b(13'd4, 5'd0, 5'd0, 3'b000));
            owner_group_pc[k] = s.pc;
            for (int r = 20; r < 23; r++) s.put(insn_addi(5'(r), 5'(r), 12'd1));
            s.put(insn_ld(5'd5, 5'd31, 12'(16 * k)));  // H
            owner_branch_pc[k] = s.pc;

            // B is mispredicted in odd rounds, and M to Y then lie on its wrong path
            rejoin = s.pc + 64'(4 * (queue + 8));
            if (k % 2 == 1) s.put_mispredicted(enc_b(13'(rejoin - s.pc), 5'd0, 5'd5, 3'b001));
            else s.put(enc_b(13'd4, 5'd0, 5'd5, 3'b001));
            s.put(insn_ld(5'd6, 5'd31, 12'(16 * k + 8)));  // M

            // Y's id is three below B's with the other wrap bit
            for (int unsigned i = 0; i < queue - 5; i++) begin
              if (i % 8 == 7) s.put(insn_addi(5'd23, 5'd23, 12'd1));
              else s.put(32'h0ff0_000f);
            end
            owner_younger_pc[k] = s.pc;
            s.put_mispredicted(enc_b(13'd8, 5'd0, 5'd6, 3'b001));  // bne x6, x0, +8
            s.put(enc_j(21'(WRONG_PATH_AREA - s.pc), 5'd0));
            while (s.pc < rejoin) s.put(insn_addi(5'd24, 5'd24, 12'd1));
          end
          s.wrong_block(WRONG_FENCES);
        end
      end
      "reserve_share": begin
        if (tid < 3) begin
          s.data(0, RESERVE_POINTER);
          if (reserve_kind() == "fp") s.put(insn_fld(5'd1, 5'd31, 12'd0));
          else s.put(insn_ld(5'd1, 5'd31, 12'd0));
          for (int unsigned i = 0; i < RESERVE_STALLED; i++) s.put(reserve_insn(reserve_kind(), 1'b1, i));
        end else begin
          reserve_stream_pc = s.pc;
          for (int unsigned i = 0; i < RESERVE_STREAM; i++) s.put(reserve_insn(reserve_kind(), 1'b0, i));
        end
      end
      "sole_room": begin
        // Threads 1 and 3 share the integer divider, so thread 3 waits for both divides
        case (tid)
          0: for (int unsigned i = 0; i < SOLE_ROOM_STREAM; i++) s.put(insn_addi(5'(1 + i % 28), 5'd0, 12'(i)));
          2: s.put(enc_r(7'b0001101, 5'd3, 5'd2, 3'b000, 5'd1, 7'b1010011));  // fdiv.d f1, f2, f3
          default: s.put(insn_muldiv(3'b100, 5'd1, 5'd2, 5'd3));  // div x1, x2, x3
        endcase
        if (tid != 0) repeat (SOLE_ROOM_FENCES) s.put(32'h0ff0_000f);
      end
      default: $fatal(1, "unknown scenario %s", name);
    endcase
  endfunction

  // Threads that run the rounds of the limit scenarios
  function automatic int unsigned plusarg_bound();
    int unsigned mask;
    if (!$value$plusargs("BOUND_THREADS=%d", mask)) mask = 1;
    return mask;
  endfunction

  function automatic int unsigned scenario_rounds(input string name);
    if (name == "limit_held") return limit_rounds;
    return (name == "double_take") ? DOUBLE_ROUNDS : SCENARIO_ROUNDS;
  endfunction

  // Returns the entry point, or zero when the scenario leaves the thread to another image
  function automatic logic [63:0] build_scenario(input tb_memory image, input string name,
                                                 input int unsigned tid);
    scenario_image s;
    s = new(image, tid);
    case (name)
      "queue_share", "queue_share_b": begin
        // Multiplies fill queue A, divides queue B
        logic [2:0] fill_op;
        fill_op = (name == "queue_share_b") ? 3'b100 : 3'b000;
        s.prologue();
        if (tid != 0) begin
          s.alu_stream(STREAM_ALU_LENGTH);
        end else begin
          // The multiplies ahead of the branch leave the filled queue at least WIDTH entries
          // fuller than the other one by the time the branch is taken, a few fences later, so that
          // steering puts the branch in the other queue and its issue frees no entry of the share
          // before R. They wait on a load that the scenario driver releases only at the kill.
          for (int unsigned k = 0; k < SCENARIO_ROUNDS; k++) begin
            s.data(8 * k, 64'd1);
            s.put(insn_ld(5'd9, 5'd31, 12'(QUEUE_FILL_OFFSET + 8 * k)));
            for (int i = 0; i < QUEUE_FILL_AHEAD; i++) s.put(insn_muldiv(fill_op, 5'd14, 5'd9, 5'd9));
            repeat (QUEUE_FILL_GAP) s.put(32'h0ff0_000f);
            s.put(insn_ld(5'd5, 5'd31, 12'(8 * k)));
            s.put_mispredicted(enc_b(13'(4 * (QUEUE_FILL_WRONG + 2)), 5'd0, 5'd5, 3'b001));
            for (int i = 0; i < QUEUE_FILL_WRONG; i++) s.put(insn_muldiv(fill_op, 5'd10, 5'd9, 5'd9));
            s.put(enc_j(21'(QUEUE_FILL_SINK - s.pc), 5'd0));
            s.put(insn_muldiv(fill_op, 5'd11, 5'd12, 5'd12));  // correct path
            s.put(insn_addi(5'd13, 5'd11, 12'd1));
          end
          for (int i = 0; i < 256; i++) image.write32(QUEUE_FILL_SINK + 64'(4 * i), 32'h0ff0_000f);
        end
      end
      "regs_held": begin
        // Thread 1 holds most of the rest of the pool behind its own held loads, which the
        // scenario releases shortly before thread 0's branch resolves
        s.prologue();
        for (int unsigned k = 0; k < SCENARIO_ROUNDS; k++) begin
          if (tid == 0) begin
            s.branch_to_wrong_block(k);
            for (int r = 20; r < 26; r++) s.put(insn_addi(5'(r), 5'd0, 12'(k)));
          end else begin
            s.data(8 * k, 64'(k));
            s.put(insn_ld(5'd5, 5'd31, 12'(8 * k)));
            for (int unsigned i = 0; i < REGS_HELD_WRONG; i++) s.put(insn_addi(5'(6 + i % 24), 5'd0, 12'(i)));
          end
        end
        if (tid == 0) s.wrong_block(WRONG_DESTINATIONS);
      end
      "ckpt_held": begin
        s.prologue();
        if (tid != 0) begin
          s.alu_stream(STREAM_ALU_LENGTH);
        end else begin
          for (int unsigned k = 0; k < SCENARIO_ROUNDS; k++) begin
            s.branch_to_wrong_block(k);
            s.put(enc_b(13'd4, 5'd0, 5'd0, 3'b000));  // beq x0, x0, +4, the first correct-path micro-op
            s.put(insn_addi(5'd20, 5'd20, 12'd1));
          end
          s.wrong_block(WRONG_BRANCHES);
        end
      end
      "double_take": begin
        s.prologue();
        case (tid)
          // The wrong paths of threads 0 and 1 take no register, so that threads 2 and 3 meet
          // the recoveries with the whole integer pool to draw from
          0, 1: begin
            for (int unsigned k = 0; k < DOUBLE_ROUNDS; k++) begin
              s.data(8 * k, 64'd1);
              if (tid == 0) begin
                // An extra ALU micro-op in every other pair of rounds moves thread 0's branch to
                // the other queue, so that the two threads' branches meet on different ports in
                // some rounds whatever the steering phases
                if ((k / 2) % 2 == 1) s.put(insn_addi(5'd21, 5'd21, 12'd1));
                s.put(insn_ld(5'd5, 5'd31, 12'(8 * k)));
              end else begin
                // An extra ALU micro-op in odd rounds moves thread 1's branch to the other queue
                if (k % 2 == 1) s.put(insn_addi(5'd20, 5'd20, 12'd1));
                s.put(insn_fld(5'd5, 5'd31, 12'(8 * k)));
                s.put(insn_fmv_x_d(5'd5, 5'd5));
              end
              s.put_mispredicted(enc_b(13'd8, 5'd0, 5'd5, 3'b001));  // bne x5, x0, +8
              s.put(enc_j(21'(WRONG_PATH_AREA - s.pc), 5'd0));
              for (int r = 20; r < 26; r++) s.put(insn_addi(5'(r), 5'(r), 12'd1));
            end
            s.wrong_block(WRONG_FENCES);
          end
          default: s.int_stream(STREAM_ALU_LENGTH);
        endcase
      end
      "pool_held", "cap_held": begin
        // Beside the capped thread, the other threads take no integer register. Each of their
        // FP square roots holds a queue of fences behind it, so that they keep more micro-ops in
        // flight than the capped thread and do not starve it under ICOUNT.
        s.prologue();
        if (tid != 0) begin
          repeat (FENCE_GROUPS) begin
            s.put(enc_r(7'b0101101, 5'd0, 5'd2, 3'b000, 5'd3, 7'b1010011));  // fsqrt.d f3, f2
            repeat (FENCE_GROUP_LENGTH) s.put(32'h0ff0_000f);
          end
        end else begin
          for (int unsigned k = 0; k < SCENARIO_ROUNDS; k++) begin
            s.branch_behind_stream(k, (name == "pool_held") ? POOL_HELD_STREAM : CAP_HELD_STREAM);
          end
          s.wrong_destinations();
        end
      end
      "limit_held": begin
        // Threads outside +BOUND_THREADS run ALU micro-ops. With +LIMIT_LAST the filler takes
        // the bound thread to its limit ahead of the branch, so the wrong path frees nothing.
        int unsigned filler;
        limit_setup();
        s.prologue();
        if (((plusarg_bound() >> tid) & 1) == 0) begin
          s.alu_stream(LIMIT_STREAM_PER_ROUND * limit_rounds);
        end else begin
          for (int unsigned k = 0; k < limit_rounds; k++) begin
            filler = 0;
            if ($test$plusargs("LIMIT_LAST")) filler = limit_static(limit_of_round(k), limit_threads()) - limit_own_use(limit_of_round(k));
            s.limit_round(k, limit_of_round(k), filler);
          end
          foreach (limit_order[i]) s.limit_wrong_block(limit_order[i]);
        end
      end
      "mem_fill": begin
        // Loads and stores in turn take their base from one held load, so that they wait in the
        // memory queue until its fill. Stores write above the bytes that the loads read.
        s.prologue();
        if (tid != 0) begin
          s.alu_stream(STREAM_ALU_LENGTH);
        end else begin
          for (int unsigned k = 0; k < MEM_FILL_EPISODES; k++) begin
            s.data(8 * k, RANDOM_DATA + 64'(MEM_FILL_POINTER));
            s.put(insn_ld(5'd5, 5'd31, 12'(8 * k)));
            for (int unsigned i = 0; i < MEM_FILL_DEPENDENTS; i++) begin
              if (i % 2 == 0) s.put(insn_ld(5'(6 + (i / 2) % 8), 5'd5, 12'(8 * (i / 2))));
              else s.put(insn_sd(5'd5, 5'd5, 12'(12'h200 + 8 * (i / 2))));
            end
          end
          for (int unsigned i = 0; i < MEM_FILL_DEPENDENTS / 2; i++) s.data(MEM_FILL_POINTER + 8 * i, 64'(1000 + i));
        end
      end
      "write_wake", "spec_cancel", "late_wake": begin
        s.prologue();
        for (int unsigned k = 0; k < WAKE_EPISODES; k++) s.wake_episode(k, name == "write_wake");
        repeat (16) s.put(32'h0ff0_000f);
      end
      "corner_recoveries": begin
        s.prologue();
        for (int unsigned k = 0; k < SCENARIO_ROUNDS; k++) begin
          // Independent ALU work ahead of some episodes, so that the branches of threads 0
          // and 1 are not always steered to the same queue and port
          if (tid < 2) begin
            repeat ((tid == 0) ? k % 2 : (k / 2) % 2) s.put(insn_addi(5'd20, 5'd20, 12'd1));
          end
          case (tid)
            0: s.branch_on_load(k);
            1: s.branch_on_fp_load(k);
            2: s.fault_on_load(k);
            default: s.nested_branches(k);
          endcase
        end
      end
      "queue_full_recovery": begin
        s.prologue();
        // The threads take turns to park enough wrong-path work to fill queue A, while the
        // other parks two entries, its reserve
        for (int unsigned k = 0; k < SCENARIO_ROUNDS; k++) begin
          s.branch_over_queue_fill(k, tid == 1, (k % 2 == tid) ? QUEUE_FILL_WRONG : 2);
        end
        for (int i = 0; i < 256; i++) image.write32(QUEUE_FILL_SINK + 64'(4 * i), 32'h0ff0_000f);
      end
      "flush_commit": begin
        if (tid != 2) return '0;
        s.prologue();
        for (int unsigned k = 0; k < FLUSH_EPISODES; k++) begin
          s.put(insn_muldiv(3'b100, 5'd5, 5'd6, 5'd7));  // div x5, x6, x7
          s.put(insn_sd(5'd5, 5'd31, 12'(8 * k)));
          s.put(insn_sd(5'd5, 5'd31, 12'(512 + 8 * k)));
          flush_addi_pc[tid].push_back(s.pc);
          s.put(insn_addi(5'd1, 5'd1, 12'd1));
          s.put(insn_addi(5'd2, 5'd2, 12'd3));
          s.put(32'h0000_0073);  // ecall with x17 clear, resumed
          s.put(insn_addi(5'd3, 5'd1, 12'd5));
          s.put(enc_r(7'b0, 5'd2, 5'd3, 3'b000, 5'd4, 7'b0110011));  // add x4, x3, x2
          s.put(enc_b(13'd8, 5'd0, 5'd4, 3'b000));  // beq x4, x0, +8, never taken
          s.put(insn_addi(5'd6, 5'd4, 12'd7));
          s.put(insn_addi(5'd7, 5'd1, 12'd2));
          s.put(insn_ld(5'd8, 5'd31, 12'(8 * k)));
          s.put(enc_r(7'b0, 5'd8, 5'd3, 3'b000, 5'd9, 7'b0110011));
        end
      end
      "commit_kill", "commit_kill_pair", "commit_kill_flush": begin
        // A missing load holds commit while a run of ALU micro-ops completes behind it. The
        // mispredicted branch on the load resolves while the run commits from the head, and
        // every third episode stops the run with a resumed ECALL. The other two scenarios
        // release the held loads of threads 0 and 1 in rounds. Their episodes have no ECALL,
        // except thread 1's of the flush scenario, which traps right behind its load. Threads
        // 2 and 3 beside them run without the divides, which would hold the late bus.
        s.prologue();
        if (name == "commit_kill" || tid >= 2) begin
          for (int unsigned k = 0; k < COMMIT_KILL_EPISODES; k++) begin
            s.commit_kill_episode(k, name == "commit_kill", COMMIT_KILL_RUN, (k % 3 == 2) ? COMMIT_KILL_RUN / 2 : -1);
          end
        end else begin
          for (int unsigned k = 0; k < SCENARIO_ROUNDS; k++) begin
            s.commit_kill_episode(k, 1'b0, COMMIT_KILL_PAIR_RUN, (name == "commit_kill_flush" && tid == 1) ? 0 : -1);
          end
        end
        s.wrong_block(WRONG_KILL_CHAIN);
      end
      "ckpt_full": begin
        // Each branch waits for its own held load and goes on to the next word either way, so
        // only a forced mispredict restores it. Every group renames x5 and one of x6 to x13.
        s.prologue();
        for (int unsigned e = 0; e < CKPT_EPISODES; e++) begin
          for (int unsigned k = 0; k < CKPT_BRANCHES; k++) begin
            s.data(CKPT_STRIDE * e + 8 * k, 64'(k + 1));
            s.put(insn_ld(5'd5, 5'd31, 12'(CKPT_STRIDE * e + 8 * k)));
            if (k == 0) ckpt_first_branch[e] = s.pc;
            s.put(enc_b(13'd4, 5'd0, 5'd5, 3'b001));  // bne x5, x0, +4
            s.put(enc_r(7'b0, 5'd5, 5'(6 + k % 8), 3'b000, 5'(6 + k % 8), 7'b0110011));
          end
          for (int unsigned r = 6; r < 13; r++) begin
            s.put(enc_r(7'b0, 5'(r), 5'd14, 3'b000, 5'd14, 7'b0110011));  // add x14, x14, xr
          end
        end
      end
      "store_refetch": begin
        // The store's data waits for a divide, so the younger load to its bytes reads memory
        // first and is flagged when the store completes
        s.prologue();
        for (int unsigned k = 0; k < REFETCH_EPISODES; k++) begin
          s.data(8 * k, 64'h1000 + 64'(k));
          s.put(insn_muldiv(3'b100, 5'd5, 5'd20, 5'(1 + k % 7)));  // div x5, x20, xn
          s.put(insn_addi(5'd5, 5'd5, 12'(k)));
          s.put(insn_sd(5'd5, 5'd31, 12'(8 * k)));
          s.put(insn_ld(5'd8, 5'd31, 12'(8 * k)));
          s.put(enc_r(7'b0, 5'd8, 5'd9, 3'b000, 5'd9, 7'b0110011));  // add x9, x9, x8
          repeat (k % 3) s.put(insn_addi(5'd10, 5'd10, 12'd1));
        end
      end
      "rob_fill": begin
        s.prologue();
        for (int unsigned k = 0; k < ROB_FILL_EPISODES; k++) begin
          s.data(8 * k, 64'(k + 100));
          s.put(insn_ld(5'd5, 5'd31, 12'(8 * k)));
          for (int unsigned i = 0; i < ROB_FILL_LENGTH; i++) begin
            case (i % 4)
              0, 2: s.put(insn_addi(5'(1 + (i / 4) % 4), 5'(1 + (i / 4) % 4), 12'(i)));
              1: s.put(NOP_INSN);
              default: s.put(32'h0ff0_000f);
            endcase
          end
          s.put(enc_r(7'b0, 5'd1, 5'd5, 3'b000, 5'd1, 7'b0110011));  // add x1, x5, x1
        end
      end
      "issue_timing": begin
        s.prologue();
        timing_alu_first = s.pc;
        for (int unsigned i = 0; i < TIMING_ALU_CHAIN; i++) s.put(insn_addi(5'd1, 5'd1, 12'd1));

        // The pointer chase waits for the ALU chain, so that the two never compete for a port
        s.put(enc_r(7'b0100000, 5'd1, 5'd1, 3'b000, 5'd10, 7'b0110011));  // sub x10, x1, x1
        s.put(enc_r(7'b0, 5'd31, 5'd10, 3'b000, 5'd10, 7'b0110011));  // add x10, x10, x31
        s.put(insn_addi(5'd10, 5'd10, 12'h400));
        timing_load_first = s.pc;
        for (int unsigned k = 0; k < TIMING_LOAD_CHAIN; k++) begin
          // Node k holds the base that puts node k + 1 at offset 8 (k + 1)
          s.data(12'h400 + 16 * k, TIMING_NODES + 64'(16 * (k + 1)) - 64'(8 * (k + 1)));
          s.put(insn_ld(5'd5, 5'd10, 12'(8 * k)));
          s.put(insn_addi(5'd6, 5'd5, 12'd1));
          s.put(insn_addi(5'd7, 5'd6, -12'sd1));
          s.put(insn_addi(5'd10, 5'd7, 12'd0));
        end

        // Every later chain starts from the end of the one before, so that at most one
        // micro-op of the scenario is ready in any cycle
        s.put(insn_addi(5'd11, 5'd10, 12'd3));
        timing_mul_first = s.pc;
        for (int unsigned i = 0; i < TIMING_MUL_CHAIN; i++) s.put(insn_muldiv(3'b000, 5'd11, 5'd11, 5'd12));
        s.put(insn_addi(5'd13, 5'd11, 12'd1));

        timing_cross_first = s.pc;
        for (int unsigned k = 0; k < TIMING_CROSS_ROUNDS; k++) begin
          s.put(enc_r(7'b1101001, 5'd2, 5'd13, 3'b000, 5'd1, 7'b1010011));  // fcvt.d.l f1, x13
          s.put(enc_r(7'b0000001, 5'd1, 5'd1, 3'b000, 5'd2, 7'b1010011));  // fadd.d f2, f1, f1
          s.put(insn_fmv_x_d(5'd13, 5'd2));
          s.put(insn_addi(5'd13, 5'd13, 12'd1));
        end

        timing_div_first = s.pc;
        for (int unsigned k = 0; k < TIMING_DIV_ROUNDS; k++) begin
          s.put(insn_muldiv(3'b100, 5'd14, 5'd13, 5'd12));  // div x14, x13, x12
          s.put(insn_addi(5'd13, 5'd14, 12'd7));
        end

        s.put(enc_r(7'b1101001, 5'd2, 5'd13, 3'b000, 5'd2, 7'b1010011));  // fcvt.d.l f2, x13
        timing_fdiv_first = s.pc;
        for (int unsigned k = 0; k < TIMING_FDIV_ROUNDS; k++) begin
          s.put(enc_r(7'b0001101, 5'd2, 5'd2, 3'b000, 5'd3, 7'b1010011));  // fdiv.d f3, f2, f2
          s.put(enc_r(7'b0000001, 5'd3, 5'd2, 3'b000, 5'd2, 7'b1010011));  // fadd.d f2, f2, f3
        end

        // Fences fill the reorder buffer behind the chains. Without them the words fetched
        // past the final ECALL compete for the ports of the last chains.
        repeat (TIMING_TAIL_FENCES) s.put(32'h0ff0_000f);
      end
      "ckpt_owner", "reserve_share", "sole_room": build_sharing(s, name, tid);
      default: $fatal(1, "unknown scenario %s", name);
    endcase
    s.epilogue();
    return MEM_BASE;
  endfunction

endpackage
