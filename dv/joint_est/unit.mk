# =============================================================================
# unit.mk
# Joint estimator unit tests
# =============================================================================

TESTS += joint_est joint_est_solve

test-joint_est:       ; @$(call run_sim,joint_est,dv/joint_est/joint_est.f,tb_joint_est,1)
test-joint_est_solve: ; @$(call run_sim,joint_est_solve,dv/joint_est/solve.f,tb_solve,2)
