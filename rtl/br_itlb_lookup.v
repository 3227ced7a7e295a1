// One ITLB lookup port: the CAM compare over every entry, bypass and Sv39
// range checks, and the requester's fault register. Entries carry their PMP
// result from the fill, so only an untranslated fetch runs the PMP check here,
// on the VA itself and without waiting for the CAM.
`include "br_defs.vh"

module br_itlb_lookup #(
    parameter ENTRIES    = 48,
    parameter PMP_CFG_W  = 8,
    parameter PMP_ADDR_W = 42
) (
    // Translation state
    input wire [`BR_PRIV_W-1:0] priv,
    input wire                  translate,
    input wire                  sv48,
    input wire [`BR_ASID_W-1:0] asid,

    // Request
    input wire                 valid,
    input wire [`BR_VPN_W-1:0] vpn,

    // Entries
    input wire [           ENTRIES-1:0] entry_valid,
    input wire [ ENTRIES*`BR_VPN_W-1:0] entry_vpn,
    input wire [         ENTRIES*3-1:0] entry_ignore,
    input wire [ENTRIES*`BR_ASID_W-1:0] entry_asid,
    input wire [           ENTRIES-1:0] entry_global,
    input wire [           ENTRIES-1:0] entry_sv48,
    input wire [           ENTRIES-1:0] entry_user,
    input wire [           ENTRIES-1:0] entry_pmp_fault,
    input wire [ ENTRIES*`BR_PPN_W-1:0] entry_ppn,

    // This requester's fault register
    input wire                   fault_valid,
    input wire [  `BR_VPN_W-1:0] fault_vpn,
    input wire [`BR_FAULT_W-1:0] fault_code,

    // PMP
    input wire [`BR_PMP_ENTRIES*PMP_CFG_W-1:0] pmp_cfg,
    input wire [`BR_PMP_ENTRIES*PMP_ADDR_W-1:0] pmp_addr,
    input wire [`BR_PMP_ENTRIES*(PMP_ADDR_W-10)-1:0] napot_mask,

    // Result
    output wire                   hit,
    output wire [  `BR_PPN_W-1:0] ppn,
    output wire [`BR_FAULT_W-1:0] fault,
    output wire [    ENTRIES-1:0] match,
    output wire                   walk
);

  // VPN slices of 9 bits, slice 3 is VA[47:39]
  localparam PART_W = 9;
  localparam LEVELS = 3;
  localparam TOP_LO = PART_W * LEVELS;
  localparam TOP_W = `BR_VPN_W - TOP_LO;

  // CAM compare
  genvar i;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_cam
      wire [`BR_VPN_W-1:0] tag = entry_vpn[i*`BR_VPN_W+:`BR_VPN_W];
      wire [   LEVELS-1:0] ignore = entry_ignore[i*LEVELS+:LEVELS];
      wire                 asid_ok;
      wire                 top_ok;
      wire [   LEVELS-1:0] part_ok;

      assign asid_ok = entry_global[i] || (entry_asid[i*`BR_ASID_W+:`BR_ASID_W] == asid);
      assign top_ok = vpn[`BR_VPN_W-1:TOP_LO] == tag[`BR_VPN_W-1:TOP_LO];
      assign part_ok[0] = ignore[0] || (vpn[0+:PART_W] == tag[0+:PART_W]);
      assign part_ok[1] = ignore[1] || (vpn[PART_W+:PART_W] == tag[PART_W+:PART_W]);
      assign part_ok[2] = ignore[2] || (vpn[2*PART_W+:PART_W] == tag[2*PART_W+:PART_W]);
      assign match[i] = entry_valid[i] && (entry_sv48[i] == sv48) && asid_ok && top_ok && (&part_ok);
    end
  endgenerate

  // One-hot select
  reg     [`BR_PPN_W-1:0] sel_ppn;
  reg     [   LEVELS-1:0] sel_ignore;
  reg                     sel_user;
  reg                     sel_pmp_fault;
  integer                 k;
  always @(*) begin
    sel_ppn = {`BR_PPN_W{1'b0}};
    sel_ignore = {LEVELS{1'b0}};
    sel_user = 1'b0;
    sel_pmp_fault = 1'b0;
    for (k = 0; k < ENTRIES; k = k + 1) begin
      sel_ppn = sel_ppn | ({`BR_PPN_W{match[k]}} & entry_ppn[k*`BR_PPN_W+:`BR_PPN_W]);
      sel_ignore = sel_ignore | ({LEVELS{match[k]}} & entry_ignore[k*LEVELS+:LEVELS]);
      sel_user = sel_user | (match[k] & entry_user[k]);
      sel_pmp_fault = sel_pmp_fault | (match[k] & entry_pmp_fault[k]);
    end
  end

  // Superpages take the low PPN bits from the VPN
  wire [`BR_PPN_W-1:0] translated_ppn;
  assign translated_ppn[0+:PART_W] = sel_ignore[0] ? vpn[0+:PART_W] : sel_ppn[0+:PART_W];
  assign translated_ppn[PART_W+:PART_W] = sel_ignore[1] ? vpn[PART_W+:PART_W] : sel_ppn[PART_W+:PART_W];
  assign translated_ppn[2*PART_W+:PART_W] = sel_ignore[2] ? vpn[2*PART_W+:PART_W] : sel_ppn[2*PART_W+:PART_W];
  assign translated_ppn[`BR_PPN_W-1:TOP_LO] = sel_ppn[`BR_PPN_W-1:TOP_LO];

  wire entry_hit = |match;
  wire user_fail = (priv == `BR_PRIV_U) ? !sel_user : sel_user;
  wire canonical = sv48 || (vpn[`BR_VPN_W-1:TOP_LO] == {TOP_W{vpn[TOP_LO-1]}});
  wire fault_hit = fault_valid && (fault_vpn == vpn);
  wire bypass_range = |vpn[`BR_VPN_W-1:`BR_PPN_W];

  assign ppn = translate ? translated_ppn : vpn[`BR_PPN_W-1:0];

  // PMP on an untranslated fetch
  wire bypass_pmp_fault;
  /* verilator lint_off UNUSEDSIGNAL */
  wire bypass_pmp_partial;
  /* verilator lint_on UNUSEDSIGNAL */
  br_pmp #(
      .PMP_CFG_W (PMP_CFG_W),
      .PMP_ADDR_W(PMP_ADDR_W)
  ) u_pmp (
      .priv      (priv),
      .ppn       (vpn[`BR_PPN_W-1:0]),
      .ppn_mask  ({`BR_PPN_W{1'b0}}),
      .pmp_cfg   (pmp_cfg),
      .pmp_addr  (pmp_addr),
      .napot_mask(napot_mask),
      .fault     (bypass_pmp_fault),
      .partial   (bypass_pmp_partial)
  );

  // Page faults rank above access faults
  reg [`BR_FAULT_W-1:0] fault_sel;
  always @(*) begin
    if (!translate) begin
      fault_sel = (bypass_range || bypass_pmp_fault) ? `BR_FAULT_ACCESS : `BR_FAULT_NONE;
    end else if (!canonical) begin
      fault_sel = `BR_FAULT_PAGE;
    end else if (entry_hit) begin
      fault_sel = user_fail ? `BR_FAULT_PAGE : sel_pmp_fault ? `BR_FAULT_ACCESS : `BR_FAULT_NONE;
    end else if (fault_hit) begin
      fault_sel = fault_code;
    end else begin
      fault_sel = `BR_FAULT_NONE;
    end
  end

  // The entries answer whatever the valid bit says, so a requester may look
  // up ahead of its request. Only a valid lookup takes the held fault or
  // starts a walk.
  assign fault = fault_sel;
  assign hit   = !translate || !canonical || entry_hit || (valid && fault_hit);
  assign walk  = valid && translate && canonical && !entry_hit && !fault_hit;

endmodule
