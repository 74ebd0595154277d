[tasks]
lane0 prove
lane1 prove
lane2 prove
lane3 prove
lane4 prove
lane5 prove
lane6 prove
lane7 prove
reach cover

[options]
prove: mode prove
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
lane0: read_slang -I include -G LANE=0 --top ayb_solver_sched_formal ayb_fp_mul.v ayb_solver_seq.v ayb_solver_back.v ayb_solver_sched_props.sv
lane1: read_slang -I include -G LANE=1 --top ayb_solver_sched_formal ayb_fp_mul.v ayb_solver_seq.v ayb_solver_back.v ayb_solver_sched_props.sv
lane2: read_slang -I include -G LANE=2 --top ayb_solver_sched_formal ayb_fp_mul.v ayb_solver_seq.v ayb_solver_back.v ayb_solver_sched_props.sv
lane3: read_slang -I include -G LANE=3 --top ayb_solver_sched_formal ayb_fp_mul.v ayb_solver_seq.v ayb_solver_back.v ayb_solver_sched_props.sv
lane4: read_slang -I include -G LANE=4 --top ayb_solver_sched_formal ayb_fp_mul.v ayb_solver_seq.v ayb_solver_back.v ayb_solver_sched_props.sv
lane5: read_slang -I include -G LANE=5 --top ayb_solver_sched_formal ayb_fp_mul.v ayb_solver_seq.v ayb_solver_back.v ayb_solver_sched_props.sv
lane6: read_slang -I include -G LANE=6 --top ayb_solver_sched_formal ayb_fp_mul.v ayb_solver_seq.v ayb_solver_back.v ayb_solver_sched_props.sv
lane7: read_slang -I include -G LANE=7 --top ayb_solver_sched_formal ayb_fp_mul.v ayb_solver_seq.v ayb_solver_back.v ayb_solver_sched_props.sv
reach: read_slang -I include -G LANE=7 -D FORMAL_COVER --top ayb_solver_sched_formal ayb_fp_mul.v ayb_solver_seq.v ayb_solver_back.v ayb_solver_sched_props.sv
prep -flatten -top ayb_solver_sched_formal
opt_clean

[files]
include/ayb_params.vh ../rtl/include/ayb_params.vh
include/ayb_fp.vh ../rtl/include/ayb_fp.vh
../rtl/solver/ayb_fp_mul.v
../rtl/solver/ayb_solver_seq.v
../rtl/solver/ayb_solver_back.v
ayb_solver_sched_props.sv
