// Legality, crack count and fusion roles of one expanded instruction
module br_dec_decode (
    input  wire [31:0] insn,
    output reg         legal,
    output reg         crack,
    output reg  [ 1:0] head_kind,
    output reg  [ 2:0] tail_kind,
    output wire [ 4:0] rd,
    output wire [ 4:0] rs1
);

  // Opcodes
  localparam [6:0] OPC_LOAD = 7'b0000011;
  localparam [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam [6:0] OPC_OP_IMM = 7'b0010011;
  localparam [6:0] OPC_AUIPC = 7'b0010111;
  localparam [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam [6:0] OPC_STORE = 7'b0100011;
  localparam [6:0] OPC_STORE_FP = 7'b0100111;
  localparam [6:0] OPC_AMO = 7'b0101111;
  localparam [6:0] OPC_OP = 7'b0110011;
  localparam [6:0] OPC_LUI = 7'b0110111;
  localparam [6:0] OPC_OP_32 = 7'b0111011;
  localparam [6:0] OPC_MADD = 7'b1000011;
  localparam [6:0] OPC_MSUB = 7'b1000111;
  localparam [6:0] OPC_NMSUB = 7'b1001011;
  localparam [6:0] OPC_NMADD = 7'b1001111;
  localparam [6:0] OPC_OP_FP = 7'b1010011;
  localparam [6:0] OPC_BRANCH = 7'b1100011;
  localparam [6:0] OPC_JALR = 7'b1100111;
  localparam [6:0] OPC_JAL = 7'b1101111;
  localparam [6:0] OPC_SYSTEM = 7'b1110011;

  // Fixed system encodings
  localparam [31:0] INSN_ECALL = 32'h0000_0073;
  localparam [31:0] INSN_EBREAK = 32'h0010_0073;
  localparam [31:0] INSN_SRET = 32'h1020_0073;
  localparam [31:0] INSN_MRET = 32'h3020_0073;
  localparam [31:0] INSN_WFI = 32'h1050_0073;
  localparam [6:0] F7_SFENCE_VMA = 7'b0001001;

  // Fusion roles
  localparam [1:0] HEAD_NONE = 2'd0;
  localparam [1:0] HEAD_LUI = 2'd1;
  localparam [1:0] HEAD_AUIPC = 2'd2;
  localparam [1:0] HEAD_SLLI32 = 2'd3;
  localparam [2:0] TAIL_NONE = 3'd0;
  localparam [2:0] TAIL_ADDI = 3'd1;
  localparam [2:0] TAIL_ADDIW = 3'd2;
  localparam [2:0] TAIL_JALR = 3'd3;
  localparam [2:0] TAIL_SRLI32 = 3'd4;

  // AMO funct5
  localparam [4:0] AMO_LR = 5'b00010;
  localparam [4:0] AMO_SC = 5'b00011;

  wire [6:0] opcode = insn[6:0];
  wire [2:0] funct3 = insn[14:12];
  wire [6:0] funct7 = insn[31:25];
  wire [4:0] funct5 = insn[31:27];
  wire [4:0] rs2 = insn[24:20];
  wire [1:0] fmt = insn[26:25];
  wire [2:0] rm = insn[14:12];
  assign rd  = insn[11:7];
  assign rs1 = insn[19:15];

  // Static rounding modes 5 and 6 are reserved
  wire rm_ok = (rm != 3'd5) && (rm != 3'd6);
  wire fmt_ok = (fmt == 2'b00) || (fmt == 2'b01);
  wire amo_op_ok = (funct5 == 5'b00001) || (funct5 == 5'b00000) || (funct5 == 5'b00100) ||
      (funct5 == 5'b01100) || (funct5 == 5'b01000) || (funct5 == 5'b10000) ||
      (funct5 == 5'b10100) || (funct5 == 5'b11000) || (funct5 == 5'b11100);

  // Floating-point computational group
  reg fp_ok;
  always @(*) begin
    case (funct7)
      7'b0000000, 7'b0000001, 7'b0000100, 7'b0000101, 7'b0001000, 7'b0001001, 7'b0001100, 7'b0001101:
      fp_ok = rm_ok;
      7'b0101100, 7'b0101101: fp_ok = rm_ok && (rs2 == 5'd0);
      7'b0010000, 7'b0010001:
      fp_ok = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b010);
      7'b0010100, 7'b0010101: fp_ok = (funct3 == 3'b000) || (funct3 == 3'b001);
      7'b0100000: fp_ok = rm_ok && (rs2 == 5'd1);
      7'b0100001: fp_ok = rm_ok && (rs2 == 5'd0);
      7'b1010000, 7'b1010001:
      fp_ok = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b010);
      7'b1100000, 7'b1100001, 7'b1101000, 7'b1101001: fp_ok = rm_ok && (rs2[4:2] == 3'b000);
      7'b1110000, 7'b1110001: fp_ok = (rs2 == 5'd0) && ((funct3 == 3'b000) || (funct3 == 3'b001));
      7'b1111000, 7'b1111001: fp_ok = (rs2 == 5'd0) && (funct3 == 3'b000);
      default: fp_ok = 1'b0;
    endcase
  end

  // Legality
  always @(*) begin
    case (opcode)
      OPC_LUI, OPC_AUIPC, OPC_JAL: legal = 1'b1;
      OPC_JALR: legal = (funct3 == 3'b000);
      OPC_BRANCH: legal = (funct3 != 3'b010) && (funct3 != 3'b011);
      OPC_LOAD: legal = (funct3 != 3'b111);
      OPC_STORE: legal = !funct3[2];
      OPC_OP_IMM: begin
        case (funct3)
          3'b001:  legal = (insn[31:26] == 6'b000000);
          3'b101:  legal = (insn[31:26] == 6'b000000) || (insn[31:26] == 6'b010000);
          default: legal = 1'b1;
        endcase
      end
      OPC_OP_IMM_32: begin
        case (funct3)
          3'b000:  legal = 1'b1;
          3'b001:  legal = (funct7 == 7'b0000000);
          3'b101:  legal = (funct7 == 7'b0000000) || (funct7 == 7'b0100000);
          default: legal = 1'b0;
        endcase
      end
      OPC_OP: begin
        case (funct7)
          7'b0000000, 7'b0000001: legal = 1'b1;
          7'b0100000: legal = (funct3 == 3'b000) || (funct3 == 3'b101);
          default: legal = 1'b0;
        endcase
      end
      OPC_OP_32: begin
        case (funct7)
          7'b0000000: legal = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b101);
          7'b0100000: legal = (funct3 == 3'b000) || (funct3 == 3'b101);
          7'b0000001: legal = (funct3 == 3'b000) || funct3[2];
          default: legal = 1'b0;
        endcase
      end
      OPC_MISC_MEM: begin
        case (funct3)
          3'b000:  legal = 1'b1;
          3'b001:  legal = (insn[31:20] == 12'b0) && (rs1 == 5'd0) && (rd == 5'd0);
          default: legal = 1'b0;
        endcase
      end
      OPC_SYSTEM: begin
        case (funct3)
          3'b000:
          legal = (insn == INSN_ECALL) || (insn == INSN_EBREAK) || (insn == INSN_SRET) ||
              (insn == INSN_MRET) || (insn == INSN_WFI) || ((funct7 == F7_SFENCE_VMA) && (rd == 5'd0));
          3'b100: legal = 1'b0;
          default: legal = 1'b1;
        endcase
      end
      OPC_AMO: begin
        if ((funct3 != 3'b010) && (funct3 != 3'b011)) legal = 1'b0;
        else if (funct5 == AMO_LR) legal = (rs2 == 5'd0);
        else legal = (funct5 == AMO_SC) || amo_op_ok;
      end
      OPC_LOAD_FP, OPC_STORE_FP: legal = (funct3 == 3'b010) || (funct3 == 3'b011);
      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: legal = fmt_ok && rm_ok;
      OPC_OP_FP: legal = fp_ok;
      default: legal = 1'b0;
    endcase
  end

  // Two-part instructions
  always @(*) begin
    case (opcode)
      OPC_JAL: crack = (rd != 5'd0);
      OPC_JALR: crack = (rd != 5'd0);
      OPC_STORE, OPC_STORE_FP: crack = 1'b1;
      OPC_AMO: crack = (funct5 != AMO_LR) && (funct5 != AMO_SC);
      default: crack = 1'b0;
    endcase
  end

  // Fusion roles
  always @(*) begin
    head_kind = HEAD_NONE;
    if (rd != 5'd0) begin
      if (opcode == OPC_LUI) head_kind = HEAD_LUI;
      else if (opcode == OPC_AUIPC) head_kind = HEAD_AUIPC;
      else if ((opcode == OPC_OP_IMM) && (funct3 == 3'b001) && (insn[31:20] == 12'd32))
        head_kind = HEAD_SLLI32;
    end

    tail_kind = TAIL_NONE;
    if ((opcode == OPC_OP_IMM) && (funct3 == 3'b000)) tail_kind = TAIL_ADDI;
    else if ((opcode == OPC_OP_IMM_32) && (funct3 == 3'b000)) tail_kind = TAIL_ADDIW;
    else if ((opcode == OPC_JALR) && (funct3 == 3'b000)) tail_kind = TAIL_JALR;
    else if ((opcode == OPC_OP_IMM) && (funct3 == 3'b101) && (insn[31:20] == 12'd32))
      tail_kind = TAIL_SRLI32;
  end

endmodule
