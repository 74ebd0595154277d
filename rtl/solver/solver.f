-F fp.f
-F cfg.f
ayb_solver_lane.v
ayb_solver_seq.v
ayb_solver_colbuf.v
ayb_solver_load.v
ayb_solver_pivot.v
ayb_solver_gram.v
ayb_solver_back.v
ayb_solver_check.v
ayb_solver_write.v
ayb_solver_ctrl.v
ayb_solver.v
