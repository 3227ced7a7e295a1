// D1: instruction starts across windows, blocks and one taken end.
//
// Up to six instructions leave per cycle from the chain that br_dec_view lays
// out and br_dec_group cuts into a group, into the D2 register. We keep the
// decode position and the stage state here. The stage also checks predicted-taken ends
// (predecode correction), turns faulting bytes into exception slots and stops
// the stream behind an exception. An entry pushed in this cycle (a bypass read)
// that starts a stream is decoded from its start and windows alone. Its end
// and break come with the verdict in the next cycle and are applied to the D2
// register then, which trims the group and rewinds the stage if needed.
`include "br_defs.vh"

module br_dec_align (
    input wire clk,
    input wire rst,

    // Squash bus: valid as it arrives, and the whole bus one cycle later
    input wire                     sq_arrive,
    input wire                     sq_valid,
    input wire [`BR_FTQ_PTR_W-1:0] sq_ptr,
    input wire [    `BR_REL_W-1:0] sq_rel,
    input wire                     sq_keep,
    input wire                     sq_backend,
    input wire                     sq_brk,
    input wire                     sq_taken,

    // Entry i is the one being pushed
    input wire h0_new,
    input wire h1_new,
    input wire h2_new,

    // Stored fields of entry i, for the paths that do not wait for the push
    input wire        h0_q_first,
    input wire        h0_q_two,
    input wire        h0_q_stream,
    input wire [ 1:0] h0_q_roff,
    input wire        h0_q_last,
    input wire        h0_q_use_start,
    input wire [ 6:0] h0_q_idx,
    input wire [ 6:0] h0_q_own_end,
    input wire        h0_q_n0_pos,
    input wire [17:0] h0_q_below0,
    input wire [17:0] h0_q_at0,
    input wire [17:0] h0_q_below1,
    input wire [17:0] h0_q_at1,
    input wire [17:0] h0_q_below2,
    input wire [17:0] h0_q_at2,
    input wire [ 6:0] h0_q_idx1,
    input wire [ 6:0] h0_q_idx2,
    input wire [ 6:0] h0_q_own_end1,
    input wire [ 6:0] h0_q_base1,
    input wire [ 6:0] h0_q_own_end2,
    input wire [ 6:0] h0_q_base2,
    input wire        h0_q_brk,
    input wire        h0_q_taken,
    input wire        h0_q_dead,
    input wire        h1_q_first,
    input wire [ 1:0] h1_q_roff,
    input wire        h1_q_last,
    input wire        h1_q_brk,
    input wire        h1_q_taken,
    input wire        h1_q_dead,
    input wire        h2_q_first,
    input wire [ 1:0] h2_q_roff,
    input wire        h2_q_last,
    input wire        h2_q_brk,
    input wire        h2_q_taken,
    input wire        h2_q_dead,

    // Oldest fetch-buffer entry
    input wire                     h0_has_data,
    input wire                     h0_cut_valid,
    input wire [    `BR_REL_W-1:0] h0_cut_rel,
    input wire                     h0_cut_keep,
    input wire [`BR_FTQ_PTR_W-1:0] h0_ptr,
    input wire [  `BR_WADDR_W-1:0] h0_win,
    input wire                     h0_two,
    input wire                     h0_stream,
    input wire [     `BR_VA_W-1:0] h0_start,
    input wire [2*`BR_FAULT_W-1:0] h0_fault,
    input wire [   `BR_LINE_W-1:0] h0_data,
    input wire                     h0_nocache,
    input wire                     h0_extra_end,

    // Second entry
    input wire                     h1_has_data,
    input wire                     h1_cut_valid,
    input wire [    `BR_REL_W-1:0] h1_cut_rel,
    input wire                     h1_cut_keep,
    input wire [`BR_FTQ_PTR_W-1:0] h1_ptr,
    input wire [  `BR_WADDR_W-1:0] h1_win,
    input wire                     h1_two,
    input wire                     h1_stream,
    input wire [              4:1] h1_start_hw,
    input wire [2*`BR_FAULT_W-1:0] h1_fault,
    input wire [   `BR_LINE_W-1:0] h1_data,
    input wire                     h1_nocache,
    input wire                     h1_extra_end,

    // Third entry
    input wire                     h2_has_data,
    input wire                     h2_cut_valid,
    input wire [    `BR_REL_W-1:0] h2_cut_rel,
    input wire                     h2_cut_keep,
    input wire [`BR_FTQ_PTR_W-1:0] h2_ptr,
    input wire [  `BR_WADDR_W-1:0] h2_win,
    input wire                     h2_two,
    input wire                     h2_stream,
    input wire [              4:1] h2_start_hw,
    input wire [2*`BR_FAULT_W-1:0] h2_fault,
    input wire [   `BR_LINE_W-1:0] h2_data,
    input wire                     h2_nocache,
    input wire                     h2_extra_end,

    // Verdict on the bypass read pushed in the last cycle
    input wire [`BR_REL_W-1:0] bv_end_rel,
    input wire                 bv_brk,
    input wire                 bv_last,
    input wire                 bv_moved,
    input wire                 bv_redo,

    // Windows read before a probe or flush
    input wire nocache_all,

    output wire [1:0] pop_count,
    output wire [3:0] pop_sel,

    // Stage state for the head's index arithmetic
    output wire [6:1] pos_lo,
    output wire       start_ok,
    output wire       resume,

    // D2 register
    input  wire                                   d2_take,
    output wire [              `BR_DEC_WIDTH-1:0] d2_valid,
    output reg  [           `BR_DEC_WIDTH*32-1:0] d2_bits,
    output reg  [     `BR_DEC_WIDTH*`BR_VA_W-1:0] d2_pc,
    output reg  [`BR_DEC_WIDTH*`BR_FTQ_PTR_W-1:0] d2_ptr,
    output reg  [    `BR_DEC_WIDTH*`BR_REL_W-1:0] d2_rel,
    output reg  [  `BR_DEC_WIDTH*`BR_FAULT_W-1:0] d2_fault,
    output reg  [              `BR_DEC_WIDTH-1:0] d2_hihalf,
    output wire [              `BR_DEC_WIDTH-1:0] d2_taken,
    output reg  [              `BR_DEC_WIDTH-1:0] d2_entry,
    output reg  [              `BR_DEC_WIDTH-1:0] d2_nocache,

    // Predecode correction
    output reg                      pd_valid,
    output reg  [`BR_FTQ_PTR_W-1:0] pd_ptr,
    output wire [    `BR_REL_W-1:0] pd_rel,
    output reg  [    `BR_REL_W-1:0] pd_end_rel,
    output reg  [     `BR_VA_W-1:0] pd_target,

    // Exception delivered by D3
    input wire                     stop_valid,
    input wire [`BR_FTQ_PTR_W-1:0] stop_ptr,
    input wire [    `BR_REL_W-1:0] stop_rel,

    // Instruction in D3 or D4 that holds the squash point
    input wire                  late_hit,
    input wire [`BR_REL_W-1:0] late_rel,
    input wire [`BR_REL_W-1:0] late_start,
    input wire [          2:0] late_size,
    input wire [ `BR_VA_W-1:0] late_pc,
    input wire                  late_jump,

    // End of the squashed block
    input wire                  sq_end_found,
    input wire [`BR_REL_W-1:0] sq_end_rel,

    // Lanes that a taken override keeps behind a pair head
    output reg  [`BR_DEC_WIDTH-1:0] d2_keep,

    // Override that the outstanding correction of its block supersedes
    output wire ov_superseded,

    output wire busy
);

  `include "br_func.vh"

  localparam LANES = `BR_DEC_WIDTH;
  localparam HW = 16;
  localparam PW = `BR_FTQ_PTR_W;
  localparam RW = `BR_REL_W;
  localparam FW = `BR_FAULT_W;
  localparam VW = `BR_VA_W;

  // Stage state
  reg             sync_reg;
  reg             sync_next;
  reg             fresh_reg;
  reg             fresh_next;
  reg [   VW-1:0] pos_reg;
  reg [   VW-1:0] pos_next;
  reg             halt_reg;
  reg             halt_next;
  reg [   PW-1:0] halt_ptr_reg;
  reg [   PW-1:0] halt_ptr_next;
  reg [   RW-1:0] halt_rel_reg;
  reg [   RW-1:0] halt_rel_next;
  reg             pd_wait_reg;
  reg             pd_wait_next;
  reg             carry_go_reg;
  reg             carry_go_next;
  reg             drop_head_reg;
  reg             drop_head_next;
  reg             entry_wait_reg;
  reg             entry_wait_next;
  reg             resume_reg;
  reg             resume_next;
  reg             last_valid_reg;
  reg             last_valid_next;
  reg [   PW-1:0] last_ptr_reg;
  reg [   PW-1:0] last_ptr_next;
  reg [   RW-1:0] last_rel_reg;
  reg [   RW-1:0] last_rel_next;
  reg             last_jump_reg;
  reg             last_jump_next;

  // D2 register control
  reg [LANES-1:0] d2_valid_reg;
  reg [LANES-1:0] d2_taken_reg;
  reg [LANES-1:0] d2_new_reg;
  reg [LANES-1:0] d2_branch_reg;

  // Late fields of the entry that was new in the last cycle
  reg             late_two_reg;
  reg             late_halt_reg;

  // Stage state in front of the last group
  reg             before_sync_reg;
  reg             before_fresh_reg;
  reg [   VW-1:0] before_pos_reg;
  reg             before_entry_wait_reg;
  reg             before_resume_reg;
  reg             before_last_valid_reg;
  reg [   PW-1:0] before_last_ptr_reg;
  reg [   RW-1:0] before_last_rel_reg;
  reg             before_last_jump_reg;

  // Stage state after the fixup of the D2 register
  reg             sync_cur;
  reg             fresh_cur;
  reg [   VW-1:0] pos_cur;
  reg             halt_cur;
  reg             entry_wait_cur;
  reg             resume_cur;
  reg             last_valid_cur;
  reg [   PW-1:0] last_ptr_cur;
  reg [   RW-1:0] last_rel_cur;
  reg             last_jump_cur;
  reg             fix_end;
  reg             fix_any;
  reg [LANES-1:0] fix_kill;

  // Instruction held across a predecode correction
  reg             carry_valid_reg;
  reg             carry_valid_next;
  reg             carry_full_reg;
  reg             carry_full_next;
  reg [   HW-1:0] carry_lo_reg;
  reg [   HW-1:0] carry_lo_next;
  reg [   HW-1:0] carry_hi_reg;
  reg [   HW-1:0] carry_hi_next;
  reg [   VW-1:0] carry_pc_reg;
  reg [   VW-1:0] carry_pc_next;
  reg [   PW-1:0] carry_ptr_reg;
  reg [   PW-1:0] carry_ptr_next;
  reg [   RW-1:0] carry_rel_reg;
  reg [   RW-1:0] carry_rel_next;
  reg             carry_nocache_reg;
  reg             carry_nocache_next;
  reg             carry_entry_reg;
  reg             carry_entry_next;
  reg             carry_head_reg;
  reg             carry_head_next;
  reg             carry_load_reg;
  reg             carry_load_next;
  reg [   PW-1:0] carry_follow_ptr_reg;
  reg [      5:0] carry_follow_hw_reg;
  reg [LANES-1:0] carry_at_reg;
  reg [LANES-1:0] d2_full_reg;
  reg [LANES-1:0] d2_head_reg;

  reg             pd_valid_next;
  reg [   PW-1:0] pd_ptr_next;
  reg [   RW-1:0] pd_rel_reg;
  reg [   RW-1:0] pd_rel_next;
  reg             pd_cover_reg;
  reg             pd_cover_next;
  reg [   RW-1:0] pd_end_rel_next;
  reg [   VW-1:0] pd_target_next;
  reg             pd_pair_reg;
  reg             pd_pair_next;
  reg [     31:0] pd_second_reg;
  reg [     31:0] pd_second_next;
  reg             pd_second_jump_reg;
  reg             pd_second_jump_next;
  reg             late_wait_reg;
  reg             pd_out_reg;
  reg             pd_lane_wait_reg;
  reg             pd_lane_wait_next;
  reg             pd_lane_solo_reg;
  reg             pd_lane_solo_next;
  reg             next_pair0_reg;
  reg             next_pair1_reg;
  reg             next_odd_reg;
  reg [      4:1] start_hw_reg;
  reg [LANES-1:0] last_lane_reg;
  reg [LANES-1:0] last_lane_next;
  reg [LANES-1:0] halt_lane_reg;
  reg [LANES-1:0] halt_lane_next;
  reg [     31:0] next_bits0_reg;
  reg [     31:0] next_bits1_reg;
  reg             next_jump0_reg;
  reg             next_jump1_reg;

  // A held instruction that is whole leaves without a read, so it keeps
  // the clock running until it has left, and so does a late correction.
  // The D2 register counts before its fixup and squash masks, which keeps
  // the bypass verdict off the idle output at the cost of a busy cycle.
  assign busy = pd_valid || pd_lane_wait_reg || (carry_valid_reg && carry_full_reg) || late_wait_reg ||
      (|d2_valid_reg);
  assign pos_lo = pos_reg[6:1];
  assign start_ok = !sync_reg || fresh_reg;
  assign resume = resume_reg;

  // Chain view
  wire                    use_start_q;
  wire                    entry0;
  wire [          VW-1:0] pos_eff;
  wire [          RW-1:0] pos_rel;
  wire                    n0_pos;
  wire                    h0_skip;
  wire                    h0_active;
  wire                    brk_last0;
  wire                    h1_ok;
  wire                    h2_ok;
  wire                    pre_ok;
  wire [          HW-1:0] pre_hw;
  wire [          FW-1:0] pre_fault;
  wire [            31:0] next_bits0;
  wire [            31:0] next_bits1;
  wire                    next_pair0;
  wire                    next_pair1;
  wire                    next_jump0;
  wire                    next_jump1;
  wire                    next_odd;
  wire [       LANES-1:0] c_ready;
  wire [       LANES-1:0] c_is32;
  wire [       LANES-1:0] c_hi_ok;
  wire [       LANES-1:0] c_exc;
  wire [       LANES-1:0] c_hihalf;
  wire [    LANES*FW-1:0] lane_cause;
  wire [       LANES-1:0] c_cut;
  wire [       LANES-1:0] c_pd;
  wire [       LANES-1:0] c_taken;
  wire [       LANES-1:0] c_head;
  wire [       LANES-1:0] c_branch;
  wire [       LANES-1:0] c_win_end;
  wire [    LANES*32-1:0] lane_bits;
  wire [    LANES*VW-1:0] lane_pc;
  wire [    LANES*PW-1:0] lane_ptr;
  wire [    LANES*RW-1:0] lane_rel;
  wire [       LANES-1:0] c_entry;
  wire [       LANES-1:0] c_nocache;
  wire [       LANES-1:0] c_new;
  wire [         LANES:0] st_ge0;
  wire [         LANES:0] st_ge1;
  wire [         LANES:0] st_ge2;
  wire [(LANES+1)*VW-1:0] st_pc;

  br_dec_view u_view (
      .h0_new        (h0_new),
      .h1_new        (h1_new),
      .h2_new        (h2_new),
      .h0_q_first    (h0_q_first),
      .h0_q_two      (h0_q_two),
      .h0_q_stream   (h0_q_stream),
      .h0_q_roff     (h0_q_roff),
      .h0_q_use_start(h0_q_use_start),
      .h0_q_idx      (h0_q_idx),
      .h0_q_own_end  (h0_q_own_end),
      .h0_q_n0_pos   (h0_q_n0_pos),
      .h0_q_below0   (h0_q_below0),
      .h0_q_at0      (h0_q_at0),
      .h0_q_below1   (h0_q_below1),
      .h0_q_at1      (h0_q_at1),
      .h0_q_below2   (h0_q_below2),
      .h0_q_at2      (h0_q_at2),
      .h0_q_idx1     (h0_q_idx1),
      .h0_q_idx2     (h0_q_idx2),
      .h0_q_own_end1 (h0_q_own_end1),
      .h0_q_base1    (h0_q_base1),
      .h0_q_own_end2 (h0_q_own_end2),
      .h0_q_base2    (h0_q_base2),
      .h0_q_last     (h0_q_last),
      .h0_q_brk      (h0_q_brk),
      .h0_q_taken    (h0_q_taken),
      .h0_q_dead     (h0_q_dead),
      .h1_q_first    (h1_q_first),
      .h1_q_roff     (h1_q_roff),
      .h1_q_last     (h1_q_last),
      .h1_q_brk      (h1_q_brk),
      .h1_q_taken    (h1_q_taken),
      .h1_q_dead     (h1_q_dead),
      .h2_q_first    (h2_q_first),
      .h2_q_roff     (h2_q_roff),
      .h2_q_last     (h2_q_last),
      .h2_q_brk      (h2_q_brk),
      .h2_q_taken    (h2_q_taken),
      .h2_q_dead     (h2_q_dead),
      .h0_has_data   (h0_has_data),
      .h0_cut_valid  (h0_cut_valid),
      .h0_cut_rel    (h0_cut_rel),
      .h0_cut_keep   (h0_cut_keep),
      .h0_ptr        (h0_ptr),
      .h0_win        (h0_win),
      .h0_stream     (h0_stream),
      .h0_start      (h0_start),
      .h0_fault      (h0_fault),
      .h0_data       (h0_data),
      .h0_nocache    (h0_nocache),
      .h0_extra_end      (h0_extra_end),
      .h1_has_data   (h1_has_data),
      .h1_cut_valid  (h1_cut_valid),
      .h1_cut_rel    (h1_cut_rel),
      .h1_cut_keep   (h1_cut_keep),
      .h1_ptr        (h1_ptr),
      .h1_win        (h1_win),
      .h1_two        (h1_two),
      .h1_stream     (h1_stream),
      .h1_start_hw   (h1_start_hw),
      .h1_fault      (h1_fault),
      .h1_data       (h1_data),
      .h1_nocache    (h1_nocache),
      .h1_extra_end      (h1_extra_end),
      .h2_has_data   (h2_has_data),
      .h2_cut_valid  (h2_cut_valid),
      .h2_cut_rel    (h2_cut_rel),
      .h2_cut_keep   (h2_cut_keep),
      .h2_ptr        (h2_ptr),
      .h2_win        (h2_win),
      .h2_two        (h2_two),
      .h2_stream     (h2_stream),
      .h2_start_hw   (h2_start_hw),
      .h2_fault      (h2_fault),
      .h2_data       (h2_data),
      .h2_nocache    (h2_nocache),
      .h2_extra_end      (h2_extra_end),
      .sync          (sync_reg),
      .fresh         (fresh_reg),
      .pos           (pos_reg),
      .resume        (resume_reg),
      .halt          (halt_reg),
      .drop_head     (drop_head_reg),
      .entry_wait    (entry_wait_reg),
      .carry_valid   (carry_valid_reg),
      .use_start_q   (use_start_q),
      .entry0        (entry0),
      .pos_eff       (pos_eff),
      .pos_rel       (pos_rel),
      .n0_pos        (n0_pos),
      .h0_skip       (h0_skip),
      .h0_active     (h0_active),
      .brk_last0     (brk_last0),
      .h1_ok         (h1_ok),
      .h2_ok         (h2_ok),
      .pre_ok        (pre_ok),
      .pre_hw        (pre_hw),
      .pre_fault     (pre_fault),
      .next_bits0    (next_bits0),
      .next_bits1    (next_bits1),
      .next_pair0    (next_pair0),
      .next_pair1    (next_pair1),
      .next_jump0    (next_jump0),
      .next_jump1    (next_jump1),
      .next_odd      (next_odd),
      .c_ready       (c_ready),
      .c_is32        (c_is32),
      .c_hi_ok       (c_hi_ok),
      .c_exc         (c_exc),
      .c_hihalf      (c_hihalf),
      .lane_cause    (lane_cause),
      .c_cut         (c_cut),
      .c_pd          (c_pd),
      .c_taken       (c_taken),
      .c_head        (c_head),
      .c_branch      (c_branch),
      .c_win_end     (c_win_end),
      .lane_bits     (lane_bits),
      .lane_pc       (lane_pc),
      .lane_ptr      (lane_ptr),
      .lane_rel      (lane_rel),
      .c_entry       (c_entry),
      .c_nocache     (c_nocache),
      .c_new         (c_new),
      .st_ge0        (st_ge0),
      .st_ge1        (st_ge1),
      .st_ge2        (st_ge2),
      .st_pc         (st_pc)
  );



  // Last instruction of the last group, and the instruction that stops the
  // stream, are read from their D2 lanes in the cycle after the group, so
  // the group's end select stays off these registers
  reg [PW-1:0] last_ptr_lane;
  reg [RW-1:0] last_rel_lane;
  reg [PW-1:0] halt_ptr_lane;
  reg [RW-1:0] halt_rel_lane;
  integer n;
  always @(*) begin
    last_ptr_lane = {PW{1'b0}};
    last_rel_lane = {RW{1'b0}};
    halt_ptr_lane = {PW{1'b0}};
    halt_rel_lane = {RW{1'b0}};
    for (n = 0; n < LANES; n = n + 1) begin
      last_ptr_lane = last_ptr_lane | ({PW{last_lane_reg[n]}} & d2_ptr[PW*n+:PW]);
      last_rel_lane = last_rel_lane | ({RW{last_lane_reg[n]}} & d2_rel[RW*n+:RW]);
      halt_ptr_lane = halt_ptr_lane | ({PW{halt_lane_reg[n]}} & d2_ptr[PW*n+:PW]);
      halt_rel_lane = halt_rel_lane | ({RW{halt_lane_reg[n]}} & d2_rel[RW*n+:RW]);
    end
  end

  wire [PW-1:0] last_ptr_base = (|last_lane_reg) ? last_ptr_lane : last_ptr_reg;
  wire [RW-1:0] last_rel_base = (|last_lane_reg) ? last_rel_lane : last_rel_reg;
  wire [PW-1:0] halt_ptr_base = (|halt_lane_reg) ? halt_ptr_lane : halt_ptr_reg;
  wire [RW-1:0] halt_rel_base = (|halt_lane_reg) ? halt_rel_lane : halt_rel_reg;

  // Stage enable: nothing moves in a squash cycle, in the cycle after it
  // when the squash is applied, or while the D2 register is blocked, and
  // nothing moves until a requested correction has come back as a squash
  // and a whole held instruction has left.
  // A verdict that changes a bypass entry also stops the stage for its
  // cycle, because the stored entry still holds the pushed fields until the
  // verdict is written. That way no correction is raised on an end that
  // the verdict has moved.
  // A cycle that fixes up new lanes only loads the fixed state, so that the
  // fixup stays off the D1 paths.
  // D2's squash kills are left out of d2_free, because a squash stops D1
  // through sq_valid anyway, and that keeps the squash compare off the enable
  wire                d2_free = !(|(d2_valid_reg & ~fix_kill)) || d2_take;
  wire                run_base = !sq_valid && !pd_wait_reg && d2_free && !fix_any && !bv_moved;
  wire                run = !sq_arrive && run_base;

  // A whole held instruction, with the second one of its pair if any,
  // leaves alone in the first cycle after the squash that D1 could run in.
  // D1 keeps waiting until then, so the stage enable is unchanged.
  wire                carry_out = carry_go_reg && !sq_arrive && !sq_valid && d2_free && !fix_any && !bv_moved;

  // Fixup of the lanes that came from a new entry, now that its end, break,
  // drop and size are known. A lane past the end, a lane that reaches into a
  // window the read did not fetch, every lane of a dropped read and a lane
  // that fails the predecode check are removed with all lanes
  // behind them, and the stage goes back to the first removed lane. A
  // possible pair head that reaches the end is removed as well, because its
  // second instruction lies in the next block. D1 then holds it until that
  // block's entry is in the buffer, as for a stored entry. The same goes for
  // a possible head whose successor is removed, for example one that the
  // taken end cuts, so that the stored entry raises the correction on the
  // pair and not behind a head already sent on. A branch at the taken end
  // gets its taken flag, and the entry is popped.
  // The stage does not decode in a fixup cycle. Only a bypass read is new
  // in D1, so its late fields all come with the verdict.

  reg     [LANES-1:0] fix_drop;
  reg     [LANES-1:0] fix_pair;
  reg     [LANES-1:0] fix_bad;
  reg     [LANES-1:0] fix_taken;
  reg     [     RW:0] fix_start;
  reg     [     RW:0] fix_stop;
  reg                 fix_exc;
  reg                 fix_at_end;
  reg                 fix_found;
  integer             x;
  integer             k;
  always @(*) begin
    for (x = 0; x < LANES; x = x + 1) begin
      fix_start = {1'b0, d2_rel[RW*x+:RW]};
      fix_stop = fix_start + ((d2_bits[32*x+:2] == 2'b11) ? 7'd2 : 7'd1);
      fix_exc = (d2_fault[FW*x+:FW] != `BR_FAULT_NONE);
      fix_at_end = bv_last && bv_brk && (fix_stop == {1'b0, bv_end_rel});
      fix_taken[x] = d2_new_reg[x] && d2_valid_reg[x] && fix_at_end && d2_branch_reg[x];
      fix_pair[x] = d2_new_reg[x] && d2_valid_reg[x] && d2_head_reg[x] && (fix_stop[3:0] != 4'd0);
      fix_drop[x] = d2_new_reg[x] && d2_valid_reg[x] &&
          (bv_redo || (bv_last && (fix_start >= {1'b0, bv_end_rel})) ||
           (bv_last && fix_pair[x] && (fix_stop >= {1'b0, bv_end_rel})) ||
           (!late_two_reg && (fix_stop > 7'd16)) ||
           (bv_last && bv_brk && !fix_exc && (fix_stop > {1'b0, bv_end_rel})) ||
           (fix_at_end && !fix_exc && !d2_branch_reg[x]));
    end
    for (x = 0; x < LANES - 1; x = x + 1) fix_bad[x] = fix_drop[x] || (fix_pair[x] && fix_drop[x+1]);
    fix_bad[LANES-1] = fix_drop[LANES-1];
    fix_kill[0] = fix_bad[0];
    for (x = 1; x < LANES; x = x + 1) fix_kill[x] = fix_kill[x-1] || fix_bad[x];
    fix_end        = |(fix_taken & ~fix_kill);
    fix_any        = fix_end || (|fix_drop);

    sync_cur       = sync_reg;
    fresh_cur      = fresh_reg;
    pos_cur        = pos_reg;
    entry_wait_cur = entry_wait_reg;
    resume_cur     = resume_reg;
    last_valid_cur = last_valid_reg;
    last_ptr_cur   = last_ptr_base;
    last_rel_cur   = last_rel_base;
    last_jump_cur  = last_jump_reg;
    halt_cur       = halt_reg && !((|fix_bad) && late_halt_reg);
    fix_found      = fix_bad[0];
    if (fix_bad[0]) begin
      sync_cur       = before_sync_reg;
      fresh_cur      = before_fresh_reg;
      pos_cur        = before_pos_reg;
      entry_wait_cur = before_entry_wait_reg;
      resume_cur     = before_resume_reg;
      last_valid_cur = before_last_valid_reg;
      last_ptr_cur   = before_last_ptr_reg;
      last_rel_cur   = before_last_rel_reg;
      last_jump_cur  = before_last_jump_reg;
    end
    for (x = 1; x < LANES; x = x + 1) begin
      if (!fix_found && fix_bad[x]) begin
        fix_found      = 1'b1;
        sync_cur       = 1'b1;
        fresh_cur      = !d2_new_reg[x-1];
        pos_cur        = d2_pc[VW*x+:VW];
        entry_wait_cur = 1'b0;
        last_valid_cur = 1'b1;
        last_ptr_cur   = d2_ptr[PW*(x-1)+:PW];
        last_rel_cur   = d2_rel[RW*(x-1)+:RW];
        last_jump_cur  = d2_branch_reg[x-1];
      end
    end
    if (fix_end) begin
      sync_cur       = 1'b1;
      fresh_cur      = 1'b1;
      entry_wait_cur = 1'b0;
    end
  end

  // Group leaving D1
  wire [LANES*32-1:0] list_bits;
  wire [LANES*VW-1:0] list_pc;
  wire [LANES*PW-1:0] list_ptr;
  wire [LANES*RW-1:0] list_rel;
  wire [LANES*FW-1:0] list_cause;
  wire [   LANES-1:0] f_exc;
  wire [   LANES-1:0] f_hihalf;
  wire [   LANES-1:0] f_full;
  wire [   LANES-1:0] f_taken;
  wire [   LANES-1:0] f_head;
  wire [   LANES-1:0] f_branch;
  wire [   LANES-1:0] f_entry;
  wire [   LANES-1:0] f_nocache;
  wire [   LANES-1:0] f_new;
  wire                ev_cut;
  wire                ev_exc;
  wire                ev_pd;
  wire                ev_hold;
  wire                ev_exc_new;
  wire [   LANES-1:0] pd_at;
  wire                pd_load;
  wire                skip_pd;
  wire                m_none;
  wire                used_none;
  wire [      VW-1:0] used_pc;
  wire                ge0_last;
  wire                ge1_last;
  wire                pop0;
  wire                pop1;
  wire                pop2;
  wire [   LANES-1:0] end_lane;
  wire                end_jump;
  wire [   LANES-1:0] grp_valid;

  wire                carry_join;

  br_dec_group u_group (
      .run            (run),
      .fix_end        (fix_end),
      .carry_valid    (carry_valid_reg),
      .carry_full     (carry_full_reg),
      .carry_lo       (carry_lo_reg),
      .carry_hi       (carry_hi_reg),
      .carry_pc       (carry_pc_reg),
      .carry_ptr      (carry_ptr_reg),
      .carry_rel      (carry_rel_reg),
      .carry_nocache  (carry_nocache_reg),
      .carry_entry    (carry_entry_reg),
      .carry_head     (carry_head_reg),
      .carry_join     (carry_join),
      .h0_new         (h0_new),
      .h1_new         (h1_new),
      .h2_new         (h2_new),
      .h0_skip        (h0_skip),
      .h0_active      (h0_active),
      .n0_pos         (n0_pos),
      .brk_last0      (brk_last0),
      .last_jump      (last_jump_reg),
      .pos_at_end     (h0_q_at0[0]),
      .h1_ok          (h1_ok),
      .h2_ok          (h2_ok),
      .use_start_q    (use_start_q),
      .pre_ok         (pre_ok),
      .pre_hw         (pre_hw),
      .pre_fault      (pre_fault),
      .c_ready        (c_ready),
      .c_is32         (c_is32),
      .c_hi_ok        (c_hi_ok),
      .c_exc          (c_exc),
      .c_hihalf       (c_hihalf),
      .lane_cause     (lane_cause),
      .c_cut          (c_cut),
      .c_pd           (c_pd),
      .c_taken        (c_taken),
      .c_head         (c_head),
      .c_branch       (c_branch),
      .c_win_end      (c_win_end),
      .lane_bits      (lane_bits),
      .lane_pc        (lane_pc),
      .lane_ptr       (lane_ptr),
      .lane_rel       (lane_rel),
      .c_entry        (c_entry),
      .c_nocache      (c_nocache),
      .c_new          (c_new),
      .st_ge0         (st_ge0),
      .st_ge1         (st_ge1),
      .st_ge2         (st_ge2),
      .st_pc          (st_pc),
      .list_bits      (list_bits),
      .list_pc        (list_pc),
      .list_ptr       (list_ptr),
      .list_rel       (list_rel),
      .list_cause     (list_cause),
      .f_exc          (f_exc),
      .f_hihalf       (f_hihalf),
      .f_full         (f_full),
      .f_taken        (f_taken),
      .f_head         (f_head),
      .f_branch       (f_branch),
      .f_entry        (f_entry),
      .f_nocache      (f_nocache),
      .f_new          (f_new),
      .ev_cut         (ev_cut),
      .ev_exc         (ev_exc),
      .ev_pd          (ev_pd),
      .ev_hold        (ev_hold),
      .ev_exc_new     (ev_exc_new),
      .pd_at          (pd_at),
      .pd_load        (pd_load),
      .skip_pd        (skip_pd),
      .m_none         (m_none),
      .used_none      (used_none),
      .used_pc        (used_pc),
      .ge0_last       (ge0_last),
      .ge1_last       (ge1_last),
      .pop0           (pop0),
      .pop1           (pop1),
      .pop2           (pop2),
      .pop_count      (pop_count),
      .pop_sel        (pop_sel),
      .end_lane       (end_lane),
      .end_jump       (end_jump),
      .grp_valid      (grp_valid)
  );

  wire          grp_any = |grp_valid;

  // A held instruction is copied from its D2 lane in the cycle after the
  // hold, when D1 waits for the correction and the lane data still stands.
  // That keeps the correcting lane's select off the holding registers.
  reg           carry_full_lane;
  reg  [HW-1:0] carry_lo_lane;
  reg  [HW-1:0] carry_hi_lane;
  reg  [VW-1:0] carry_pc_lane;
  reg  [PW-1:0] carry_ptr_lane;
  reg  [RW-1:0] carry_rel_lane;
  reg           carry_nocache_lane;
  reg           carry_entry_lane;
  reg           carry_head_lane;
  always @(*) begin
    carry_full_lane    = |(carry_at_reg & d2_full_reg);
    carry_nocache_lane = |(carry_at_reg & d2_nocache);
    carry_entry_lane   = |(carry_at_reg & d2_entry);
    carry_head_lane    = |(carry_at_reg & d2_head_reg);
    carry_lo_lane      = {HW{1'b0}};
    carry_hi_lane      = {HW{1'b0}};
    carry_pc_lane      = {VW{1'b0}};
    carry_ptr_lane     = {PW{1'b0}};
    carry_rel_lane     = {RW{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      carry_lo_lane  = carry_lo_lane | ({HW{carry_at_reg[k]}} & d2_bits[32*k+:HW]);
      carry_hi_lane  = carry_hi_lane | ({HW{carry_at_reg[k]}} & d2_bits[32*k+HW+:HW]);
      carry_pc_lane  = carry_pc_lane | ({VW{carry_at_reg[k]}} & d2_pc[VW*k+:VW]);
      carry_ptr_lane = carry_ptr_lane | ({PW{carry_at_reg[k]}} & d2_ptr[PW*k+:PW]);
      carry_rel_lane = carry_rel_lane | ({RW{carry_at_reg[k]}} & d2_rel[RW*k+:RW]);
    end
  end

  wire carry_full_cur = carry_load_reg ? carry_full_lane : carry_full_reg;
  wire [HW-1:0] carry_lo_cur = carry_load_reg ? carry_lo_lane : carry_lo_reg;
  wire [HW-1:0] carry_hi_cur = carry_load_reg ? carry_hi_lane : carry_hi_reg;
  wire [VW-1:0] carry_pc_cur = carry_load_reg ? carry_pc_lane : carry_pc_reg;
  wire [PW-1:0] carry_ptr_cur = carry_load_reg ? carry_ptr_lane : carry_ptr_reg;
  wire [RW-1:0] carry_rel_cur = carry_load_reg ? carry_rel_lane : carry_rel_reg;
  wire carry_nocache_cur = carry_load_reg ? carry_nocache_lane : carry_nocache_reg;
  wire carry_entry_cur = carry_load_reg ? carry_entry_lane : carry_entry_reg;
  wire carry_head_cur = carry_load_reg ? carry_head_lane : carry_head_reg;

  // Correction of a D1 lane. D1 waits from the cycle in which it decides on
  // the correction, so the lane still stands in the D2 register in the
  // next cycle, and the fields are formed from it there, off the group's
  // paths. The correction register is loaded in the first cycle after the
  // decision with no squash on its way in or being applied. A squash that
  // removes the lane drops it, and one that removes only the second
  // instruction of a pair taken along makes it a correction of the head
  // alone.
  wire lane_is32 = (carry_lo_lane[1:0] == 2'b11);
  wire lane_win_end = (carry_pc_lane[4:1] == 4'hf) || (lane_is32 && (carry_pc_lane[4:1] == 4'he));
  wire lane_cross = carry_rel_lane[0] ^ !lane_is32 ^ next_odd_reg;
  wire lane_pair = carry_head_lane && carry_full_lane && !lane_win_end &&
      (lane_cross ? next_pair1_reg : next_pair0_reg) && !pd_lane_solo_reg;
  wire lane_before = !carry_full_lane && (carry_rel_lane != {2'b00, start_hw_reg});
  wire [31:0] lane_second = lane_cross ? next_bits1_reg : next_bits0_reg;
  wire lane_second_jump = lane_cross ? next_jump1_reg : next_jump0_reg;
  wire lane_second_is32 = (lane_second[1:0] == 2'b11);
  wire [RW-1:0] lane_end_rel = carry_rel_lane + (lane_is32 ? 6'd2 : 6'd1);
  wire [RW-1:0] lane_pair_end_rel = lane_end_rel + (lane_second_is32 ? 6'd2 : 6'd1);
  wire [RW-1:0] lane_name_rel = lane_pair ? lane_end_rel : carry_rel_lane;
  wire [RW-1:0] lane_name_end = lane_pair ? lane_pair_end_rel : (lane_before ? carry_rel_lane : lane_end_rel);
  wire [2:0] lane_hw = lane_is32 ? 3'd2 : 3'd1;
  wire [2:0] lane_step = lane_pair ? lane_hw + (lane_second_is32 ? 3'd2 : 3'd1) :
      (lane_before ? 3'd0 : lane_hw);
  wire [VW-1:0] lane_target = carry_pc_lane + {{(VW - 4) {1'b0}}, lane_step, 1'b0};

  wire lane_go = pd_lane_wait_reg && !sq_arrive && !sq_valid;
  wire lane_cut = sq_valid && !ov_superseded && (sq_backend ||
      br_squashed(carry_ptr_lane, carry_rel_lane, sq_ptr, sq_rel, sq_keep) ||
      (!sq_brk && (sq_ptr == carry_ptr_lane) && (sq_rel <= lane_name_rel)));
  wire lane_split = sq_valid && !ov_superseded && br_squashed(carry_ptr_lane, lane_end_rel, sq_ptr, sq_rel, sq_keep);

  // Block and start halfword that continue the held instruction. They are
  // registered with it, so the head compare below waits only on the head's
  // own fields. A block spans at most two windows, so PC bits 6:1 suffice.
  wire [PW-1:0] carry_follow_ptr_next = br_ptr_inc(carry_ptr_cur);
  wire [5:0] carry_follow_hw_next = carry_pc_cur[6:1] + ((carry_lo_cur[1:0] == 2'b11) ? 6'd2 : 6'd1);
  assign carry_join = (h0_ptr == carry_follow_ptr_reg) && (h0_start[6:1] == carry_follow_hw_reg);

  // Second instruction of a held pair, right after the held one
  wire carry_is32 = (carry_lo_cur[1:0] == 2'b11);
  wire [RW-1:0] carry_second_rel = carry_rel_cur + (carry_is32 ? 6'd2 : 6'd1);
  wire [VW-1:0] carry_second_pc = carry_pc_reg + (carry_is32 ? {{(VW - 3) {1'b0}}, 3'd4} : {{(VW - 3) {1'b0}}, 3'd2});
  wire second_is32 = (pd_second_reg[1:0] == 2'b11);

  // An entry that the last instruction covered wholly is named by the
  // halfword before the decode position, so that the squash keeps all of it
  // and the merge still counts it as covered. The decrement sits behind the
  // register to keep it off the position arithmetic.
  assign pd_rel = pd_rel_reg - {{(RW - 1) {1'b0}}, pd_cover_reg};

  // The FTQ applies a correction that meets an override of its own block a
  // cycle after the override, and one that comes later after it anyway, and
  // the correction then sets the block's end. So while our correction is
  // out or a lane correction waits to leave, an override of its block
  // removes nothing from D1 to D4, and D1 goes on waiting with its held
  // instruction and the pair taken along.
  assign ov_superseded = sq_valid && !sq_backend && sq_brk &&
      ((pd_out_reg && (sq_ptr == pd_ptr)) || (pd_lane_wait_reg && (sq_ptr == carry_ptr_lane)));

  // Taken override behind D1. The instruction that holds the override's
  // cut (I) has left D1, so its end was never checked as a taken one. We
  // check it in the squash cycle, from the D2 to D4 registers and the
  // block's stored end. When it fails, the correction that D1 would have
  // raised is kept in the late registers while D1 waits, and it is loaded
  // from them in the next cycle without a squash. When I may head a fused
  // pair, the squash keeps the instruction right behind it in D2 and D3, so
  // the two still fuse, and the correction comes after that one, as D1
  // would raise it.
  wire ov_keep = sq_valid && !sq_backend && sq_brk && sq_taken && sq_keep && !ov_superseded;

  reg [LANES-1:0] d2_cover;
  reg [   RW-1:0] next_rel;
  reg [      2:0] lane_size;
  always @(*) begin
    for (k = 0; k < LANES; k = k + 1) begin
      lane_size = (d2_bits[32*k+:2] == 2'b11) ? 3'd2 : 3'd1;
      d2_cover[k] = d2_valid_reg[k] && !fix_kill[k] && (d2_fault[FW*k+:FW] == `BR_FAULT_NONE) &&
          (d2_ptr[PW*k+:PW] == sq_ptr) && (d2_rel[RW*k+:RW] <= sq_rel) &&
          (({1'b0, d2_rel[RW*k+:RW]} + {4'd0, lane_size}) > {1'b0, sq_rel});
    end
    d2_keep[0] = 1'b0;
    for (k = 1; k < LANES; k = k + 1) begin
      next_rel = d2_rel[RW*(k-1)+:RW] + ((d2_bits[32*(k-1)+:2] == 2'b11) ? 6'd2 : 6'd1);
      d2_keep[k] = ov_keep && d2_cover[k-1] && d2_head_reg[k-1] && d2_valid_reg[k] && !fix_kill[k] &&
          (d2_fault[FW*k+:FW] == `BR_FAULT_NONE) && (d2_ptr[PW*k+:PW] == sq_ptr) &&
          (d2_rel[RW*k+:RW] == next_rel);
    end
  end

  reg          held_hit;
  reg [RW-1:0] held_start;
  reg [   2:0] held_size;
  reg [VW-1:0] held_pc;
  reg          held_jump;
  always @(*) begin
    held_hit   = late_hit;
    held_start = late_start;
    held_size  = late_size;
    held_pc    = late_pc;
    held_jump  = late_jump;
    for (k = 0; k < LANES; k = k + 1) begin
      if ((d2_cover[k] && !((k < LANES - 1) && d2_keep[(k+1)%LANES])) || d2_keep[k]) begin
        held_hit   = 1'b1;
        held_start = held_start | d2_rel[RW*k+:RW];
        held_size  = held_size | ((d2_bits[32*k+:2] == 2'b11) ? 3'd2 : 3'd1);
        held_pc    = held_pc | d2_pc[VW*k+:VW];
        held_jump  = held_jump | d2_branch_reg[k];
      end
    end
  end

  wire [RW-1:0] held_name = late_hit ? late_rel : held_start;
  wire [RW:0] held_end = {1'b0, held_start} + {4'd0, held_size};
  wire held_real = held_jump && sq_end_found && (held_end == {1'b0, sq_end_rel});
  wire held_fix = ov_keep && held_hit && !held_real;

  // A taken override keeps its block's last halfword, which can be the
  // upper half of the instruction that D1 passed last. That instruction's
  // start then stands for the squash point when D1 drops the rest of its entry.
  wire [RW-1:0] last_cut_rel = (ov_keep && held_hit) ? held_start : sq_rel;

  // Late correction registers. The fields are loaded in every cycle
  // without a late correction, so only the wait bit waits for the check.
  reg          late_wait_next;
  reg [PW-1:0] late_ptr_reg;
  reg [RW-1:0] late_start_reg;
  reg [RW-1:0] late_name_reg;
  reg [RW-1:0] late_end_reg;
  reg [VW-1:0] late_pc_reg;
  reg [   2:0] late_size_reg;
  wire late_go = late_wait_reg && !sq_arrive && !sq_valid;

  always @(*) begin
    late_wait_next = late_wait_reg && !late_go;
    if (sq_valid && (sq_backend || br_squashed(late_ptr_reg, late_start_reg, sq_ptr, sq_rel, sq_keep)))
      late_wait_next = 1'b0;
    if (held_fix) late_wait_next = 1'b1;
  end

  always @(posedge clk) begin
    if (rst) late_wait_reg <= 1'b0;
    else late_wait_reg <= late_wait_next;
  end

  // Correction raised and its squash not yet seen
  always @(posedge clk) begin
    if (rst) pd_out_reg <= 1'b0;
    else pd_out_reg <= pd_valid || (pd_out_reg && !(sq_valid && !ov_superseded));
  end

  always @(posedge clk) begin
    if (!late_wait_reg) begin
      late_ptr_reg   <= sq_ptr;
      late_start_reg <= held_start;
      late_name_reg  <= held_name;
      late_end_reg   <= held_end[RW-1:0];
      late_pc_reg    <= held_pc;
      late_size_reg  <= held_size;
    end
  end

  wire [VW-1:0] late_target = late_pc_reg + {{(VW - 4) {1'b0}}, late_size_reg, 1'b0};

  // State update
  always @(*) begin
    sync_next       = sync_cur;
    fresh_next      = fresh_cur;
    pos_next        = pos_cur;
    halt_next       = halt_cur;
    halt_ptr_next   = halt_ptr_base;
    halt_rel_next   = halt_rel_base;
    halt_lane_next  = {LANES{1'b0}};
    last_lane_next  = {LANES{1'b0}};
    pd_wait_next    = pd_wait_reg;
    drop_head_next  = drop_head_reg && !(run && h0_skip);
    entry_wait_next = entry_wait_cur;
    resume_next     = resume_cur && !(run && h0_active);
    // A stream start entered without an instruction leaving yet
    if (run && h0_skip) entry_wait_next = 1'b0;
    else if (run && h0_active)
      entry_wait_next = (entry0 || entry_wait_reg) && used_none && !pop0 && !(carry_valid_reg && carry_join);
    last_valid_next    = last_valid_cur;
    last_ptr_next      = last_ptr_cur;
    last_rel_next      = last_rel_cur;
    last_jump_next     = last_jump_cur;
    carry_valid_next   = carry_valid_reg;
    carry_load_next    = 1'b0;
    carry_full_next    = carry_full_cur;
    carry_lo_next      = carry_lo_cur;
    carry_hi_next      = carry_hi_cur;
    carry_pc_next      = carry_pc_cur;
    carry_ptr_next     = carry_ptr_cur;
    carry_rel_next     = carry_rel_cur;
    carry_nocache_next = carry_nocache_cur || nocache_all;
    carry_entry_next   = carry_entry_cur;
    carry_head_next    = carry_head_cur;
    pd_valid_next      = run && pd_load && h0_active && !n0_pos && !carry_valid_reg;
    // Correction fields count only with pd_valid, so they are loaded without
    // an enable: at the entry in every cycle that D1 runs, and from the D2
    // lane in every cycle that a lane correction waits
    pd_ptr_next        = pd_ptr;
    pd_rel_next        = pd_rel_reg;
    pd_cover_next      = pd_cover_reg;
    pd_end_rel_next    = pd_end_rel;
    pd_target_next     = pd_target;
    pd_pair_next       = pd_pair_reg;
    pd_second_next     = pd_second_reg;
    pd_second_jump_next = pd_second_jump_reg;
    if (run && h0_active && !n0_pos && !carry_valid_reg) begin
      pd_ptr_next     = h0_ptr;
      pd_rel_next     = pos_rel;
      pd_cover_next   = 1'b1;
      pd_end_rel_next = pos_rel;
      pd_target_next  = pos_eff;
      pd_pair_next    = 1'b0;
    end else if (pd_lane_wait_reg) begin
      pd_ptr_next     = carry_ptr_lane;
      pd_rel_next     = lane_name_rel;
      pd_cover_next   = lane_before;
      pd_end_rel_next = lane_name_end;
      pd_target_next  = lane_target;
      pd_pair_next    = lane_pair;
      pd_second_next  = lane_second;
      pd_second_jump_next = lane_second_jump;
    end

    // An instruction sent on to the next block by its correction is not
    // held after all
    if (carry_load_reg && lane_before) carry_valid_next = 1'b0;

    carry_go_next = carry_go_reg;
    if (carry_out) begin
      pd_wait_next     = 1'b0;
      carry_go_next    = 1'b0;
      carry_valid_next = 1'b0;
      last_valid_next  = 1'b1;
      last_ptr_next    = carry_ptr_reg;
      last_rel_next    = pd_pair_reg ? carry_second_rel : carry_rel_reg;
      last_jump_next   = pd_pair_reg && pd_second_jump_reg;
    end

    if (run && h0_skip) begin
      fresh_next = 1'b1;
    end else if (run && h0_active && !n0_pos && !carry_valid_reg) begin
      // The chain has already passed this entry
      fresh_next = 1'b1;
      pos_next   = pos_eff;
      sync_next  = 1'b1;
      if (skip_pd) begin
        pd_wait_next = 1'b1;
        resume_next  = 1'b1;
        sync_next    = 1'b0;
      end
    end else if (run && h0_active) begin
      sync_next = 1'b1;
      pos_next  = used_pc;
      if (pop2) fresh_next = 1'b1;
      else if (pop1) fresh_next = !ge1_last;
      else if (pop0) fresh_next = !ge0_last;
      else fresh_next = 1'b0;

      if (carry_valid_reg && !m_none) carry_valid_next = 1'b0;

      if (!m_none) begin
        last_valid_next = 1'b1;
        last_lane_next  = end_lane;
        last_jump_next  = end_jump;
      end

      if (ev_cut) sync_next = 1'b0;

      if (ev_exc) begin
        halt_next     = 1'b1;
        halt_lane_next = end_lane;
      end

      if (ev_pd) begin
        pd_wait_next = 1'b1;
        resume_next  = 1'b1;
        sync_next    = 1'b0;
        if (ev_hold) begin
          carry_valid_next = 1'b1;
          carry_load_next  = 1'b1;
        end
      end
    end

    // Squash
    if (sq_valid && !ov_superseded) begin
      if (sq_backend) begin
        entry_wait_next  = 1'b0;
        resume_next      = 1'b0;
        drop_head_next   = 1'b0;
        sync_next        = 1'b0;
        fresh_next       = 1'b1;
        halt_next        = 1'b0;
        carry_valid_next = 1'b0;
        last_valid_next  = 1'b0;
        last_jump_next   = 1'b0;
      end else begin
        // The rest of an entry already entered lies past the squash point.
        // While D1 waits at a stream start it entered, the last instruction
        // belongs to an older stream and may lie more than a queue length
        // back, where the pointer compare fails, so we skip it. A squash that
        // removes that instruction also kills the entered entry.
        if (last_valid_cur && !entry_wait_cur &&
            br_squashed(last_ptr_cur, last_rel_cur, sq_ptr, last_cut_rel, 1'b0)) begin
          sync_next       = 1'b0;
          last_valid_next = 1'b0;
          last_jump_next  = 1'b0;
          entry_wait_next = 1'b0;
          if (sync_cur && !fresh_cur) drop_head_next = 1'b1;
        end
        if (halt_cur && br_squashed(halt_ptr_base, halt_rel_base, sq_ptr, sq_rel, sq_keep))
          halt_next = 1'b0;
        if (carry_valid_reg && br_squashed(carry_ptr_cur, carry_rel_cur, sq_ptr, sq_rel, sq_keep))
          carry_valid_next = 1'b0;
        if (carry_valid_reg && br_squashed(carry_ptr_cur, carry_second_rel, sq_ptr, sq_rel, sq_keep))
          pd_pair_next = 1'b0;
      end
      // A whole held instruction still waits to leave
      pd_wait_next  = carry_valid_next && carry_full_cur;
      carry_go_next = carry_valid_next && carry_full_cur;
    end

    // Lane correction still to leave
    pd_lane_wait_next = pd_lane_wait_reg && !lane_go && !lane_cut && !late_wait_next;
    pd_lane_solo_next = pd_lane_solo_reg || lane_split;
    if (run && pd_load && !(h0_active && !n0_pos && !carry_valid_reg)) begin
      pd_lane_wait_next = 1'b1;
      pd_lane_solo_next = 1'b0;
    end
    if (lane_go) pd_valid_next = 1'b1;
    if (pd_lane_wait_next) begin
      pd_wait_next  = 1'b1;
      carry_go_next = 1'b0;
    end

    // Correction on an instruction that D1 has passed. D1 waits from the
    // squash cycle until the correction's own squash. The head entry may
    // still be the one the instruction came from, when the override came
    // before D1 finished it, and then the rest of that entry is dropped.
    if (late_wait_next) begin
      pd_wait_next     = 1'b1;
      resume_next      = 1'b1;
      sync_next        = 1'b0;
      carry_valid_next = 1'b0;
      carry_go_next    = 1'b0;
      pd_pair_next     = 1'b0;
    end
    if (held_fix && h0_has_data && (h0_ptr == sq_ptr)) drop_head_next = 1'b1;
    if (late_go) begin
      pd_valid_next   = 1'b1;
      pd_ptr_next     = late_ptr_reg;
      pd_rel_next     = late_name_reg;
      pd_cover_next   = 1'b0;
      pd_end_rel_next = late_end_reg;
      pd_target_next  = late_target;
      pd_pair_next    = 1'b0;
    end

    // An illegal encoding found in D2 stops the stream from D3. D3 reports
    // it after the squash that reaches D1 in this cycle, so the stop stands.
    if (stop_valid) begin
      halt_next     = 1'b1;
      halt_ptr_next  = stop_ptr;
      halt_rel_next  = stop_rel;
      halt_lane_next = {LANES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sync_reg        <= 1'b0;
      fresh_reg       <= 1'b1;
      halt_reg        <= 1'b0;
      pd_wait_reg     <= 1'b0;
      carry_go_reg    <= 1'b0;
      drop_head_reg   <= 1'b0;
      entry_wait_reg  <= 1'b0;
      resume_reg      <= 1'b0;
      last_valid_reg  <= 1'b0;
      last_jump_reg   <= 1'b0;
      carry_valid_reg <= 1'b0;
      carry_load_reg  <= 1'b0;
      pd_valid        <= 1'b0;
      pd_lane_wait_reg <= 1'b0;
      pd_lane_solo_reg <= 1'b0;
      last_lane_reg   <= {LANES{1'b0}};
      halt_lane_reg   <= {LANES{1'b0}};
    end else begin
      sync_reg        <= sync_next;
      fresh_reg       <= fresh_next;
      halt_reg        <= halt_next;
      pd_wait_reg     <= pd_wait_next;
      carry_go_reg    <= carry_go_next;
      drop_head_reg   <= drop_head_next;
      entry_wait_reg  <= entry_wait_next;
      resume_reg      <= resume_next;
      last_valid_reg  <= last_valid_next;
      last_jump_reg   <= last_jump_next;
      carry_valid_reg <= carry_valid_next;
      carry_load_reg  <= carry_load_next;
      pd_valid        <= pd_valid_next;
      pd_lane_wait_reg <= pd_lane_wait_next;
      pd_lane_solo_reg <= pd_lane_solo_next;
      last_lane_reg   <= last_lane_next;
      halt_lane_reg   <= halt_lane_next;
    end
  end

  always @(posedge clk) begin
    late_two_reg          <= h0_two;
    late_halt_reg         <= ev_exc_new;
    before_sync_reg       <= sync_reg;
    before_fresh_reg      <= fresh_reg;
    before_pos_reg        <= pos_reg;
    before_entry_wait_reg <= entry_wait_reg;
    before_resume_reg     <= resume_reg;
    before_last_valid_reg <= last_valid_reg;
    before_last_ptr_reg   <= last_ptr_base;
    before_last_rel_reg   <= last_rel_base;
    before_last_jump_reg  <= last_jump_reg;
  end

  always @(posedge clk) begin
    pos_reg           <= pos_next;
    halt_ptr_reg      <= halt_ptr_next;
    halt_rel_reg      <= halt_rel_next;
    last_ptr_reg      <= last_ptr_next;
    last_rel_reg      <= last_rel_next;
    carry_full_reg    <= carry_full_next;
    carry_lo_reg      <= carry_lo_next;
    carry_hi_reg      <= carry_hi_next;
    carry_pc_reg      <= carry_pc_next;
    carry_ptr_reg     <= carry_ptr_next;
    carry_rel_reg     <= carry_rel_next;
    carry_nocache_reg <= carry_nocache_next;
    carry_entry_reg   <= carry_entry_next;
    carry_head_reg    <= carry_head_next;
    carry_follow_ptr_reg <= carry_follow_ptr_next;
    carry_follow_hw_reg  <= carry_follow_hw_next;
    pd_ptr            <= pd_ptr_next;
    pd_rel_reg        <= pd_rel_next;
    pd_cover_reg      <= pd_cover_next;
    pd_end_rel        <= pd_end_rel_next;
    pd_target         <= pd_target_next;
    pd_pair_reg       <= pd_pair_next;
    pd_second_reg     <= pd_second_next;
    pd_second_jump_reg <= pd_second_jump_next;
  end

  // D2 register. Lanes that D3 did not take in the squash cycle are hidden
  // in the next one, when the squash reaches this stage.
  reg [LANES-1:0] sq_kill;
  always @(*) begin
    for (k = 0; k < LANES; k = k + 1)
    sq_kill[k] = sq_valid && !ov_superseded &&
        (sq_backend || br_squashed(d2_ptr[PW*k+:PW], d2_rel[RW*k+:RW], sq_ptr, sq_rel, sq_keep));
  end

  // The group of a lane correction stays in D2 until the correction is
  // loaded, so it reaches D4 only when the correction's squash is applied.
  // The merge then never takes a lane that the squash removes, such as an
  // instruction in the extra window.
  wire [LANES-1:0] d2_live = d2_valid_reg & ~fix_kill & ~sq_kill;
  wire d2_hold = pd_lane_wait_reg;
  wire d2_out = d2_take && !d2_hold;
  assign d2_valid = d2_live & {LANES{!d2_hold}};
  assign d2_taken = d2_taken_reg | fix_taken;

  reg [LANES-1:0] d2_valid_next;
  always @(*) begin
    d2_valid_next = d2_out ? {LANES{1'b0}} : d2_live;
    if (grp_any) d2_valid_next = grp_valid;
    if (carry_out) d2_valid_next = {{(LANES - 2) {1'b0}}, pd_pair_reg, 1'b1};
    // A lane kept behind a pair head is restored here rather than in
    // d2_valid, which steers the stage enable
    if (!d2_out) d2_valid_next = d2_valid_next | d2_keep;
  end

  always @(posedge clk) begin
    if (rst) begin
      d2_valid_reg <= {LANES{1'b0}};
      d2_new_reg   <= {LANES{1'b0}};
    end else begin
      d2_valid_reg <= d2_valid_next;
      d2_new_reg   <= grp_any ? (grp_valid & f_new) : {LANES{1'b0}};
    end
  end

  // Lane data is loaded whenever D1 runs, since the D2 register is then
  // empty or being taken, so that the group size never steers these enables
  always @(posedge clk) begin
    if (run) begin
      for (k = 0; k < LANES; k = k + 1) begin
        d2_bits[32*k+:32]  <= list_bits[32*k+:32];
        d2_pc[VW*k+:VW]    <= list_pc[VW*k+:VW];
        d2_ptr[PW*k+:PW]   <= list_ptr[PW*k+:PW];
        d2_rel[RW*k+:RW]   <= list_rel[RW*k+:RW];
        d2_fault[FW*k+:FW] <= f_exc[k] ? list_cause[FW*k+:FW] : `BR_FAULT_NONE;
        d2_hihalf[k]       <= f_exc[k] && f_hihalf[k];
        d2_taken_reg[k]    <= f_taken[k];
        d2_branch_reg[k]   <= f_branch[k];
        d2_entry[k]        <= f_entry[k];
        d2_nocache[k]      <= f_nocache[k] || nocache_all;
        d2_full_reg[k]     <= f_full[k];
        d2_head_reg[k]     <= f_head[k];
      end
      carry_at_reg   <= pd_at;
      next_bits0_reg <= next_bits0;
      next_bits1_reg <= next_bits1;
      next_jump0_reg <= next_jump0;
      next_jump1_reg <= next_jump1;
      next_pair0_reg <= next_pair0;
      next_pair1_reg <= next_pair1;
      next_odd_reg   <= next_odd;
      start_hw_reg   <= h0_start[4:1];
    end else if (carry_out) begin
      d2_bits[31:0]      <= carry_is32 ? {carry_hi_reg, carry_lo_reg} : {16'b0, carry_lo_reg};
      d2_pc[VW-1:0]      <= carry_pc_reg;
      d2_ptr[PW-1:0]     <= carry_ptr_reg;
      d2_rel[RW-1:0]     <= carry_rel_reg;
      d2_fault[FW-1:0]   <= `BR_FAULT_NONE;
      d2_hihalf[0]       <= 1'b0;
      d2_taken_reg[0]    <= 1'b0;
      d2_branch_reg[0]   <= 1'b0;
      d2_entry[0]        <= carry_entry_reg;
      d2_nocache[0]      <= carry_nocache_reg || nocache_all;
      d2_full_reg[0]     <= 1'b1;
      d2_head_reg[0]     <= carry_head_reg;
      d2_bits[63:32]     <= second_is32 ? pd_second_reg : {16'b0, pd_second_reg[15:0]};
      d2_pc[VW+:VW]      <= carry_second_pc;
      d2_ptr[PW+:PW]     <= carry_ptr_reg;
      d2_rel[RW+:RW]     <= carry_second_rel;
      d2_fault[FW+:FW]   <= `BR_FAULT_NONE;
      d2_hihalf[1]       <= 1'b0;
      d2_taken_reg[1]    <= 1'b0;
      d2_branch_reg[1]   <= pd_second_jump_reg;
      d2_entry[1]        <= 1'b0;
      d2_nocache[1]      <= carry_nocache_reg || nocache_all;
      d2_full_reg[1]     <= 1'b1;
      d2_head_reg[1]     <= 1'b0;
    end else begin
      d2_taken_reg <= d2_taken;
      if (nocache_all) d2_nocache <= {LANES{1'b1}};
    end
  end

endmodule
