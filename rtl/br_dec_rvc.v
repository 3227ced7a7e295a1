// RVC expansion of one halfword to its 32-bit RV64 instruction
module br_dec_rvc (
    input  wire [15:0] c,
    output reg  [31:0] insn,
    output reg         illegal
);

  // Opcodes
  localparam [6:0] OPC_LOAD = 7'b0000011;
  localparam [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam [6:0] OPC_OP_IMM = 7'b0010011;
  localparam [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam [6:0] OPC_STORE = 7'b0100011;
  localparam [6:0] OPC_STORE_FP = 7'b0100111;
  localparam [6:0] OPC_OP = 7'b0110011;
  localparam [6:0] OPC_OP_32 = 7'b0111011;
  localparam [6:0] OPC_LUI = 7'b0110111;
  localparam [6:0] OPC_BRANCH = 7'b1100011;
  localparam [6:0] OPC_JALR = 7'b1100111;
  localparam [6:0] OPC_JAL = 7'b1101111;
  localparam [31:0] INSN_EBREAK = 32'h0010_0073;

  localparam [4:0] REG_ZERO = 5'd0;
  localparam [4:0] REG_RA = 5'd1;
  localparam [4:0] REG_SP = 5'd2;

  // Register fields
  wire [ 4:0] rd = c[11:7];
  wire [ 4:0] rs2 = c[6:2];
  wire [ 4:0] rd_p = {2'b01, c[4:2]};
  wire [ 4:0] rs1_p = {2'b01, c[9:7]};
  wire [ 4:0] rs2_p = {2'b01, c[4:2]};
  wire [ 2:0] funct3 = c[15:13];
  wire [ 5:0] imm6 = {c[12], c[6:2]};
  wire [11:0] imm6_sx = {{6{c[12]}}, c[12], c[6:2]};

  // Scaled offsets
  wire [11:0] addi4spn_imm = {2'b0, c[10:7], c[12:11], c[5], c[6], 2'b00};
  wire [11:0] lw_imm = {5'b0, c[5], c[12:10], c[6], 2'b00};
  wire [11:0] ld_imm = {4'b0, c[6:5], c[12:10], 3'b000};
  wire [11:0] addi16sp_imm = {{3{c[12]}}, c[4:3], c[5], c[2], c[6], 4'b0000};
  wire [19:0] lui_imm = {{14{c[12]}}, c[12], c[6:2]};
  wire [11:0] lwsp_imm = {4'b0, c[3:2], c[12], c[6:4], 2'b00};
  wire [11:0] ldsp_imm = {3'b0, c[4:2], c[12], c[6:5], 3'b000};
  wire [11:0] swsp_imm = {4'b0, c[8:7], c[12:9], 2'b00};
  wire [11:0] sdsp_imm = {3'b0, c[9:7], c[12:10], 3'b000};

  // Jump and branch offsets
  wire [20:1] j_off = {{10{c[12]}}, c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3]};
  wire [12:1] b_off = {{5{c[12]}}, c[6:5], c[2], c[11:10], c[4:3]};

  function [31:0] enc_i;
    input [11:0] imm;
    input [4:0] rs1;
    input [2:0] f3;
    input [4:0] rdst;
    input [6:0] opc;
    begin
      enc_i = {imm, rs1, f3, rdst, opc};
    end
  endfunction

  function [31:0] enc_s;
    input [11:0] imm;
    input [4:0] rsrc;
    input [4:0] rs1;
    input [2:0] f3;
    input [6:0] opc;
    begin
      enc_s = {imm[11:5], rsrc, rs1, f3, imm[4:0], opc};
    end
  endfunction

  function [31:0] enc_r;
    input [6:0] f7;
    input [4:0] rsrc;
    input [4:0] rs1;
    input [2:0] f3;
    input [4:0] rdst;
    input [6:0] opc;
    begin
      enc_r = {f7, rsrc, rs1, f3, rdst, opc};
    end
  endfunction

  always @(*) begin
    insn    = 32'b0;
    illegal = 1'b0;
    case (c[1:0])
      // Quadrant 0
      2'b00: begin
        case (funct3)
          3'b000: begin
            insn    = enc_i(addi4spn_imm, REG_SP, 3'b000, rd_p, OPC_OP_IMM);
            illegal = (c[12:5] == 8'b0);
          end
          3'b001:  insn = enc_i(ld_imm, rs1_p, 3'b011, rd_p, OPC_LOAD_FP);
          3'b010:  insn = enc_i(lw_imm, rs1_p, 3'b010, rd_p, OPC_LOAD);
          3'b011:  insn = enc_i(ld_imm, rs1_p, 3'b011, rd_p, OPC_LOAD);
          3'b101:  insn = enc_s(ld_imm, rs2_p, rs1_p, 3'b011, OPC_STORE_FP);
          3'b110:  insn = enc_s(lw_imm, rs2_p, rs1_p, 3'b010, OPC_STORE);
          3'b111:  insn = enc_s(ld_imm, rs2_p, rs1_p, 3'b011, OPC_STORE);
          default: illegal = 1'b1;
        endcase
      end

      // Quadrant 1
      2'b01: begin
        case (funct3)
          3'b000: insn = enc_i(imm6_sx, rd, 3'b000, rd, OPC_OP_IMM);
          3'b001: begin
            insn    = enc_i(imm6_sx, rd, 3'b000, rd, OPC_OP_IMM_32);
            illegal = (rd == REG_ZERO);
          end
          3'b010: insn = enc_i(imm6_sx, REG_ZERO, 3'b000, rd, OPC_OP_IMM);
          3'b011: begin
            if (rd == REG_SP) insn = enc_i(addi16sp_imm, REG_SP, 3'b000, REG_SP, OPC_OP_IMM);
            else insn = {lui_imm, rd, OPC_LUI};
            illegal = (imm6 == 6'b0);
          end
          3'b100: begin
            case (c[11:10])
              2'b00: insn = enc_i({6'b000000, imm6}, rs1_p, 3'b101, rs1_p, OPC_OP_IMM);
              2'b01: insn = enc_i({6'b010000, imm6}, rs1_p, 3'b101, rs1_p, OPC_OP_IMM);
              2'b10: insn = enc_i(imm6_sx, rs1_p, 3'b111, rs1_p, OPC_OP_IMM);
              default: begin
                if (!c[12]) begin
                  case (c[6:5])
                    2'b00:   insn = enc_r(7'b0100000, rs2_p, rs1_p, 3'b000, rs1_p, OPC_OP);
                    2'b01:   insn = enc_r(7'b0000000, rs2_p, rs1_p, 3'b100, rs1_p, OPC_OP);
                    2'b10:   insn = enc_r(7'b0000000, rs2_p, rs1_p, 3'b110, rs1_p, OPC_OP);
                    default: insn = enc_r(7'b0000000, rs2_p, rs1_p, 3'b111, rs1_p, OPC_OP);
                  endcase
                end else begin
                  case (c[6:5])
                    2'b00:   insn = enc_r(7'b0100000, rs2_p, rs1_p, 3'b000, rs1_p, OPC_OP_32);
                    2'b01:   insn = enc_r(7'b0000000, rs2_p, rs1_p, 3'b000, rs1_p, OPC_OP_32);
                    default: illegal = 1'b1;
                  endcase
                end
              end
            endcase
          end
          3'b101: insn = {j_off[20], j_off[10:1], j_off[11], j_off[19:12], REG_ZERO, OPC_JAL};
          3'b110:
          insn = {
            b_off[12], b_off[10:5], REG_ZERO, rs1_p, 3'b000, b_off[4:1], b_off[11], OPC_BRANCH
          };
          default:
          insn = {
            b_off[12], b_off[10:5], REG_ZERO, rs1_p, 3'b001, b_off[4:1], b_off[11], OPC_BRANCH
          };
        endcase
      end

      // Quadrant 2
      2'b10: begin
        case (funct3)
          3'b000:  insn = enc_i({6'b000000, imm6}, rd, 3'b001, rd, OPC_OP_IMM);
          3'b001:  insn = enc_i(ldsp_imm, REG_SP, 3'b011, rd, OPC_LOAD_FP);
          3'b010: begin
            insn    = enc_i(lwsp_imm, REG_SP, 3'b010, rd, OPC_LOAD);
            illegal = (rd == REG_ZERO);
          end
          3'b011: begin
            insn    = enc_i(ldsp_imm, REG_SP, 3'b011, rd, OPC_LOAD);
            illegal = (rd == REG_ZERO);
          end
          3'b100: begin
            if (!c[12]) begin
              if (rs2 == REG_ZERO) begin
                insn    = enc_i(12'b0, rd, 3'b000, REG_ZERO, OPC_JALR);
                illegal = (rd == REG_ZERO);
              end else begin
                insn = enc_r(7'b0, rs2, REG_ZERO, 3'b000, rd, OPC_OP);
              end
            end else begin
              if ((rs2 == REG_ZERO) && (rd == REG_ZERO)) insn = INSN_EBREAK;
              else if (rs2 == REG_ZERO) insn = enc_i(12'b0, rd, 3'b000, REG_RA, OPC_JALR);
              else insn = enc_r(7'b0, rs2, rd, 3'b000, rd, OPC_OP);
            end
          end
          3'b101:  insn = enc_s(sdsp_imm, rs2, REG_SP, 3'b011, OPC_STORE_FP);
          3'b110:  insn = enc_s(swsp_imm, rs2, REG_SP, 3'b010, OPC_STORE);
          default: insn = enc_s(sdsp_imm, rs2, REG_SP, 3'b011, OPC_STORE);
        endcase
      end

      // Not a compressed encoding
      default: illegal = 1'b1;
    endcase
  end

endmodule
