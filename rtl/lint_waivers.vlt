`verilator_config

// The top bits of the last macro column pad the word to the macro width, so nothing
// reads them. Seen only in the ASAP7 build of the RAM wrappers.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rvr_sram_sp.v" -match "*macro_rdata*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rvr_rf_1r1w.v" -match "*macro_rdata*"

// The shared constant files are included whole into every module body, so each module
// leaves most of their constants unused. The waiver is global because Verilator applies
// a waiver by file only to the first module that includes the file.
lint_off -rule UNUSEDPARAM

// The route reads the destination and the routing word of a header. Deterministic
// routing has no use for the class, length and reserved bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/route/rvr_route.v" -match "*inp_rte_hdr_s1*"

// Every input keeps a copy of the tables and can answer a read-back, but the control
// plane reads port 0's copy only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rvr_router.v" -match "*rte_tbl_rd_*"

// Every pool shows the entry behind each head. The row allocator has no use for it,
// and the output's VC allocation reads only its length.
lint_off -rule UNUSEDSIGNAL -file "*rtl/switch/rvr_tile.v" -match "*second_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/outport/rvr_outport.v" -match "*second_side*"

// The row allocator gathers the picks, the lane, turn and credit registers, the
// eligible queues and the launch lanes of its modules for its bound checker, its proofs
// and the switch testbench, and its own wiring reads only part of each.
lint_off -rule UNUSEDSIGNAL -file "*rtl/switch/rvr_tile_alloc.v" -match "*'eligible'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/switch/rvr_tile_alloc.v" -match "*'column_head'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/switch/rvr_tile_alloc.v" -match "*'column_ql'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/switch/rvr_tile_alloc.v" -match "*'turn_pool_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/switch/rvr_tile_alloc.v" -match "*'rsv_credit_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/switch/rvr_tile_alloc.v" -match "*'shared_credit_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/switch/rvr_tile_alloc.v" -match "*'pick_valid_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/switch/rvr_tile_alloc.v" -match "*'pick_orow_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/switch/rvr_tile_alloc.v" -match "*'pick_ql_q'*"

// The row allocator checks the row bus flit itself and reads only the stored entries
// of its pools, while the output's VC allocation reads the pool's head view.
lint_off -rule PINCONNECTEMPTY -file "*rtl/switch/rvr_tile.v" -match "*'head_*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/switch/rvr_tile.v" -match "*'second_*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/outport/rvr_outport.v" -match "*'stored_*"

// The list checker and the input port testbench read the advance as one valid and one
// flag, while the list state takes it per list.
lint_off -rule UNUSEDSIGNAL -file "*rtl/inport/rvr_inport_lists.v" -match "*'adv_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/inport/rvr_inport_lists.v" -match "*'adv_second'*"

// The list manager gathers the registers and flags of every list into flat vectors.
// The bound checkers and the input port testbench read the ready, re-route, read and
// sideband views, which the manager's own logic does not use, and the manager reads
// the advance of the class 0 lists only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/inport/rvr_inport_lists.v" -match "*'hd_ready_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/inport/rvr_inport_lists.v" -match "*'hd_rr_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/inport/rvr_inport_lists.v" -match "*'hd_len_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/inport/rvr_inport_lists.v" -match "*'rd_ok_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/inport/rvr_inport_lists.v" -match "*'rd_sent_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/inport/rvr_inport_lists.v" -match "*'lst_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/inport/rvr_inport_lists.v" -match "*'lst_cand'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/inport/rvr_inport_lists.v" -match "*'lst_sb_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/inport/rvr_inport_lists.v" -match "*'adv_hit'*"
