`verilator_config
// Count lines and branches of the RTL alone, so the testbench costs no build time.
// Cover properties and covergroups in dv stay on.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
coverage_off -file "*rtl/common/macros/*"

// Exclusions: each rule leaves a line range of the RTL uninstrumented. The comment
// above a rule gives its reason and, in backquotes, text that must stay on the
// first line of the range, so a rule that an edit has moved away from fails the
// coverage report instead of hiding other code.

// Sub-block scan tables: H.265 7.4.9.11 gives horizontal and vertical scans only to
// 4x4 and 8x8 transform blocks, so the 16x16 and 32x32 entries of those scans are unreachable
// Horizontal and vertical sub-block scans of 16x16 blocks never occur: `10'd576:`
coverage_off -file "*rtl/eng/nel_res_scansb.v" -lines 140-264
// Horizontal and vertical sub-block scans of 32x32 blocks never occur: `10'd832:`
coverage_off -file "*rtl/eng/nel_res_scansb.v" -lines 524-1032
// Horizontal and vertical sub-block scans of 16x16 blocks never occur: `10'd576:`
coverage_off -file "*rtl/eng/nel_res_scansb_inv.v" -lines 47-78
// Horizontal and vertical sub-block scans of 32x32 blocks never occur: `10'd832:`
coverage_off -file "*rtl/eng/nel_res_scansb_inv.v" -lines 143-270

// Reserved scan order: scanIdx is 0 to 2 (H.265 7.4.9.11), so the default item of a
// table indexed by scanIdx is never selected
// The default item only serves scanIdx 3, which the standard never derives: `default:`
coverage_off -file "*rtl/eng/nel_res_scan4.v" -lines 207
// The default item only serves scanIdx 3, which the standard never derives: `default:`
coverage_off -file "*rtl/eng/nel_res_scan4_inv.v" -lines 63

// Probability state 63: initialization (H.265 9.3.2.2) and the transitions of
// Table 9-53 keep pStateIdx of a regular context in 0 to 62
// Only pStateIdx 63 selects this item, and no context reaches it: `default: trans_lps`
coverage_off -file "*rtl/eng/nel_ade.v" -lines 141
// Only pStateIdx 63 selects this item, and no context reaches it: `default: row`
coverage_off -file "*rtl/eng/nel_ade_lps.v" -lines 74

// Storage operation decode: copy_en is raised only for the four save and load operations
// copy_en comes only with a save or load operation, so another op never meets it: `default: begin`
coverage_off -file "*rtl/eng/nel_ctx.v" -lines 86
// The counter copy decodes the same operations, so another op never meets it: `default: begin`
coverage_off -file "*rtl/eng/nel_ctx.v" -lines 111

// Defensive defaults of state machines: every assignment of the state register names
// one of its states and reset selects the idle state, so no other encoding is reachable
// The state register only holds its named states: `default: state_next = E_IDLE;`
coverage_off -file "*rtl/hdr/nel_hdr_entry.v" -lines 139
// The state register only holds its named states: `default: state_next = J_IDLE;`
coverage_off -file "*rtl/hdr/nel_hdr_job.v" -lines 551
// The state register only holds its named states: `default: state_next = S_IDLE;`
coverage_off -file "*rtl/hdr/nel_hdr_lt.v" -lines 248
// The state register only holds its named states: `default: state_next = S_IDLE;`
coverage_off -file "*rtl/hdr/nel_hdr_pic.v" -lines 502
// The state register only holds its named states: `default: state_next = P_IDLE;`
coverage_off -file "*rtl/hdr/nel_hdr_pocs.v" -lines 181
// The state register only holds its named states: `default: state_next = S_IDLE;`
coverage_off -file "*rtl/hdr/nel_hdr_pps.v" -lines 483
// The state register only holds its named states: `default: state_next = P_IDLE;`
coverage_off -file "*rtl/hdr/nel_hdr_ptl.v" -lines 135
// The state register only holds its named states: `default: state_next = S_IDLE;`
coverage_off -file "*rtl/hdr/nel_hdr_pwt.v" -lines 269
// The state register only holds its named states: `default: state_next = S_IDLE;`
coverage_off -file "*rtl/hdr/nel_hdr_rps.v" -lines 444
// The state register only holds its named states: `default: state_next = S_IDLE;`
coverage_off -file "*rtl/hdr/nel_hdr_scl.v" -lines 320
// The state register only holds its named states: `default: state_next = S_IDLE;`
coverage_off -file "*rtl/hdr/nel_hdr_slice.v" -lines 476
// The state register only holds its named states: `default: state_next = S_IDLE;`
coverage_off -file "*rtl/hdr/nel_hdr_slice_tail.v" -lines 568
// The state register only holds its named states: `default: state_next = S_IDLE;`
coverage_off -file "*rtl/hdr/nel_hdr_sps.v" -lines 645
// The state register only holds its named states: `default: state_next = L_IDLE;`
coverage_off -file "*rtl/hdr/nel_hdr_sps_lt.v" -lines 120
// The state register only holds its named states: `default: state_next = S_IDLE;`
coverage_off -file "*rtl/hdr/nel_hdr_vui.v" -lines 412
