// Brora-IFU shared widths, fields and encodings
`ifndef BR_DEFS_VH
`define BR_DEFS_VH

// Address widths
`define BR_VA_W 48
`define BR_PA_W 44
`define BR_VPN_W 36
`define BR_PPN_W 32
`define BR_ASID_W 16
`define BR_PRIV_W 2
`define BR_XLEN 64

// Windows and lines
`define BR_WIN_BYTES 32
`define BR_WIN_W 256
`define BR_WIN_HW 16
`define BR_LINE_BYTES 64
`define BR_LINE_W 512
// VA[47:5]: a window address
`define BR_WADDR_W 43
// PA[43:6]: a line address
`define BR_LADDR_W 38

// FTQ: index 0..23 plus a wrap bit for age compares
`define BR_FTQ_DEPTH 24
`define BR_FTQ_IDX_W 5
`define BR_FTQ_PTR_W 6
// Halfword position of an instruction start: VA[5:1]
`define BR_OFF_W 5
// Halfword position relative to the block's start window base, 0..34
`define BR_REL_W 6
// Exclusive block end for a block that ends by size: two windows
`define BR_REL_SIZE_END 6'd32

// Delivery
`define BR_LANES 8
`define BR_LANE_IDX_W 3
`define BR_DEC_WIDTH 6
`define BR_UOPQ_DEPTH 64
`define BR_UOPQ_PTR_W 7

// Micro-op format, 64 bits
`define BR_UOP_W 64
`define BR_UOP_LOFF 63:60
`define BR_UOP_RVC 59
`define BR_UOP_LAST 58
`define BR_UOP_KIND 57:56
`define BR_UOP_PART 55:54
`define BR_UOP_FKIND 53:51
`define BR_UOP_CAUSE 53:49
`define BR_UOP_HIHALF 48
`define BR_UOP_FIMM 47:36
`define BR_UOP_BRVC 35
`define BR_UOP_RSVD 34:32
`define BR_UOP_INSN 31:0
// Bits the delivered stream is compared on: everything but LOFF
`define BR_UOP_CMP_MASK 64'h0fff_ffff_ffff_ffff

// Micro-op kinds
`define BR_KIND_W 2
`define BR_KIND_SINGLE 2'd0
`define BR_KIND_CRACK 2'd1
`define BR_KIND_FUSED 2'd2
`define BR_KIND_EXC 2'd3

// Fused pair kinds
`define BR_FKIND_W 3
`define BR_FKIND_NONE 3'd0
`define BR_FKIND_LUI_ADDI 3'd1
`define BR_FKIND_LUI_ADDIW 3'd2
`define BR_FKIND_AUIPC_ADDI 3'd3
`define BR_FKIND_AUIPC_JALR 3'd4
`define BR_FKIND_AUIPC_JR 3'd5
`define BR_FKIND_ZEXT_W 3'd6

// Exception causes carried by exception micro-ops (mcause values)
`define BR_CAUSE_W 5
`define BR_CAUSE_NONE 5'd0
`define BR_CAUSE_FETCH_ACCESS 5'd1
`define BR_CAUSE_ILLEGAL 5'd2
`define BR_CAUSE_FETCH_PAGE 5'd12

// Fault tag on fetched bytes
`define BR_FAULT_W 2
`define BR_FAULT_NONE 2'd0
`define BR_FAULT_PAGE 2'd1
`define BR_FAULT_ACCESS 2'd2

// Branch types
`define BR_BRT_W 3
`define BR_BRT_NONE 3'd0
`define BR_BRT_COND 3'd1
`define BR_BRT_JAL 3'd2
`define BR_BRT_JALR 3'd3
`define BR_BRT_CALL 3'd4
`define BR_BRT_ICALL 3'd5
`define BR_BRT_RET 3'd6

// Redirect causes
`define BR_CAUSE_RD_W 3
`define BR_RD_DIR 3'd0
`define BR_RD_TARGET 3'd1
`define BR_RD_RET 3'd2
`define BR_RD_MISFETCH 3'd3
`define BR_RD_EXC 3'd4
`define BR_RD_XRET 3'd5
`define BR_RD_REPLAY 3'd6

// Squash sources, also the squash counter select
`define BR_SQSRC_W 2
`define BR_SQSRC_BACKEND 2'd0
`define BR_SQSRC_PREDECODE 2'd1
`define BR_SQSRC_OVERRIDE 2'd2

// Flush kinds
`define BR_FLUSH_W 2
`define BR_FLUSH_FENCEI 2'd0
`define BR_FLUSH_SFENCE 2'd1
`define BR_FLUSH_SATP 2'd2

// Privilege levels
`define BR_PRIV_U 2'd0
`define BR_PRIV_S 2'd1
`define BR_PRIV_M 2'd3

// satp
`define BR_SATP_MODE 63:60
`define BR_SATP_ASID 59:44
`define BR_SATP_PPN 43:0
`define BR_SATP_BARE 4'd0
`define BR_SATP_SV39 4'd8
`define BR_SATP_SV48 4'd9

// Page levels in walk responses and ITLB entries
`define BR_LVL_W 2
`define BR_LVL_4K 2'd0
`define BR_LVL_2M 2'd1
`define BR_LVL_1G 2'd2
`define BR_LVL_512G 2'd3

// PTE permission bits as returned by a walk: {D, A, G, U, X, W, R}
`define BR_PERM_W 7
`define BR_PERM_R 0
`define BR_PERM_W_BIT 1
`define BR_PERM_X 2
`define BR_PERM_U 3
`define BR_PERM_G 4
`define BR_PERM_A 5
`define BR_PERM_D 6

// Walk requesters
`define BR_WALK_DEMAND 1'b0
`define BR_WALK_PREFETCH 1'b1

// AXI
`define BR_AXI_ID_W 4
`define BR_AXI_DATA_W 256
`define BR_AXI_LEN_W 8
`define BR_AXI_BURST_WRAP 2'b10
`define BR_AXI_SIZE_32B 3'd5
`define BR_AXI_RESP_OKAY 2'b00
`define BR_AXI_RESP_SLVERR 2'b10
`define BR_AXI_RESP_DECERR 2'b11

// ICache
`define BR_IC_SETS 64
`define BR_IC_SET_W 6
`define BR_IC_WAYS 8
`define BR_IC_WAY_W 3
`define BR_IC_TAG_W 32
`define BR_IC_MSHRS 12
`define BR_IC_MSHR_W 4

// Register port
`define BR_REG_ADDR_W 12
`define BR_REG_DATA_W 64

// Register map (byte addresses)
`define BR_REG_CTRL 12'h000
`define BR_REG_CRIT_FE_THRESH 12'h008
`define BR_REG_CRIT_TOTAL_THRESH 12'h010
`define BR_REG_CRIT_WINDOWS 12'h018
`define BR_REG_UOC_PRIO_CAP 12'h020
`define BR_REG_UOC_HALF_LIFE 12'h028
`define BR_REG_PMPCFG0 12'h100
`define BR_REG_PMPCFG2 12'h108
`define BR_REG_PMPADDR0 12'h180
`define BR_REG_CNT_BASE 12'h400

// Register reset values
`define BR_CRIT_FE_THRESH_RST 7'd10
`define BR_CRIT_TOTAL_THRESH_RST 8'd20
`define BR_CRIT_WINDOWS_RST 4'd4
`define BR_UOC_PRIO_CAP_RST 3'd2
`define BR_UOC_HALF_LIFE_RST 16'd256

// Event counters, index into the counter block
`define BR_CNT_NUM 19
`define BR_CNT_IDX_W 5
`define BR_CNT_UOPS_UOC 5'd0
`define BR_CNT_UOPS_DEC 5'd1
`define BR_CNT_UOC_LOOKUPS 5'd2
`define BR_CNT_UOC_HITS 5'd3
`define BR_CNT_EARLY_WAKES 5'd4
`define BR_CNT_EMPTY_CYCLES 5'd5
`define BR_CNT_SQ_DIR 5'd6
`define BR_CNT_SQ_TARGET 5'd7
`define BR_CNT_SQ_RET 5'd8
`define BR_CNT_SQ_MISFETCH 5'd9
`define BR_CNT_SQ_EXC 5'd10
`define BR_CNT_SQ_XRET 5'd11
`define BR_CNT_SQ_REPLAY 5'd12
`define BR_CNT_SQ_OVERRIDE 5'd13
`define BR_CNT_SQ_PREDECODE 5'd14
`define BR_CNT_CYCLES 5'd15
`define BR_CNT_UOC_FILL_LINES 5'd16
`define BR_CNT_UOC_FILL_FULL 5'd17
`define BR_CNT_UOC_FILL_FLUSHED 5'd18
`define BR_CNT_W 48

// PMP check result from br_regs to the ITLB
`define BR_PMP_ENTRIES 16

// Predictor sweep
`define BR_SWEEP_CYCLES 256
`define BR_NPC_META_W 16

// TAGE-SC-L: six tagged tables, four 16-bit entries to a macro row, of
// 1,024 entries for the two short histories and 2,048 (two macros) for the
// four long ones, and an 8,192-entry bimodal base, 32 counters to a row
`define BR_TAGE_TABLES 6
`define BR_TAGE_SMALL_TABLES 2
`define BR_TAGE_ROW_W 9
`define BR_TAGE_BIM_ROW_W 8
`define BR_TAGE_COL_W 2
`define BR_TAGE_IDX_W 11
`define BR_TAGE_TAG_W 11
`define BR_TAGE_ENTRY_W 16
`define BR_TAGE_RAM_W 64
`define BR_TAGE_BIM_COL_W 5
// Entry fields
`define BR_TAGE_E_TAG 15:5
`define BR_TAGE_E_CTR 4:2
`define BR_TAGE_E_U 1:0
// Speculative history: circular buffer pointer, path bits, and per table
// an index fold and two tag folds
`define BR_TAGE_HPTR_W 8
`define BR_TAGE_PATH_W 16
`define BR_TAGE_FOLDS_W 31
// Statistical corrector: 6-bit counters, 64-entry index
`define BR_TAGE_SC_W 6
`define BR_TAGE_SC_IDX_W 6
// The corrector flips a weak TAGE direction at this sum or beyond, and
// trains while its sum is below the second bound
`define BR_TAGE_SC_FLIP 8'sd8
`define BR_TAGE_SC_TRAIN 8'sd12
// Loop predictor
`define BR_TAGE_LOOP_WAYS 4
`define BR_TAGE_LOOP_WAY_W 2
`define BR_TAGE_LOOP_TAG_W 12
`define BR_TAGE_LOOP_ITER_W 10

// Micro-op cache geometry
`define BR_UOC_SETS 32
`define BR_UOC_SET_W 5
`define BR_UOC_WAYS 8
`define BR_UOC_WAY_W 3
`define BR_UOC_UOPS 8
`define BR_UOC_COUNT_W 4
`define BR_UOC_LINE_W 512
// Micro-op cache tag: VA[47:10], entry offset VA[4:1], privilege, RRIP state
`define BR_UOC_TAG_W 38
`define BR_UOC_EOFF_W 4
`define BR_UOC_RRIP_W 2
`define BR_UOC_RRIP_HIT 2'd0
`define BR_UOC_RRIP_FILL 2'd2
`define BR_UOC_RRIP_FAR 2'd3
// The two added tag fields; the storage report sums these widths
`define BR_UOC_VB_W 5
`define BR_UOC_COST_W 7
// Fill builder: one-hot line sources within a beat, and where a finished
// line's VB comes from
`define BR_UOC_SRC_W 7
`define BR_UOC_FROM_END 2'd0
`define BR_UOC_FROM_OFF 2'd1
`define BR_UOC_FROM_HELD 2'd2
// Prioritization and aging settings
`define BR_UOC_PRIO_CAP_W 3
`define BR_UOC_HALF_LIFE_W 16
`define BR_UOC_PRIO_WINDOWS_W 4

// Probe and prefetch engine
`define BR_PFQ_DEPTH 16

// Criticality: idle count width, pending resteer records
`define BR_CRIT_CNT_W 7
`define BR_CRIT_RECORDS 4

`endif
