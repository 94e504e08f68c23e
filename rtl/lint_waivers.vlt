`verilator_config

// The package defines the parameters and helpers of every unit, including the ones that a build
// does not instantiate, so unused package parameters and function arguments are expected.
lint_off -rule UNUSEDPARAM -file "*chj_bpu_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*chj_bpu_pkg.sv"

// The port stubs of the PDK macros share one file and have no bodies.
lint_off -rule DECLFILENAME -file "*asap7_macros_bb.sv"
lint_off -rule UNUSEDSIGNAL -file "*asap7_macros_bb.sv"
lint_off -rule UNDRIVEN -file "*asap7_macros_bb.sv"

// The main BTB indexes by PC, thread and mode only, so the history checkpoint that the shared s0
// request carries for TAGE and ITTAGE goes unused there.
lint_off -rule UNUSEDSIGNAL -file "*chj_btb.sv" -match "*'i_req'*"

// Training receives the whole retire record, but its return-stack push flag is only for the return
// stacks.
lint_off -rule UNUSEDSIGNAL -file "*chj_train_lane.sv" -match "*function variable are not used: 'rec'[0]*"

// The walk bundle is one variable to Verilator. Its step fields (active, rd, wr, row, sel) follow
// this cycle's walk grant, while the write requests that reach the arbiter read only its clean
// field, which comes from a register. The loop through the whole bundle is therefore not a loop in
// the logic, which make elab checks bit by bit.
lint_off -rule UNOPTFLAT -file "*chj_smt_arb.sv" -match "*Circular combinational logic*"
