# =============================================================================
# unit.mk
# Joint estimator unit test
# =============================================================================

TESTS += joint_est

test-joint_est: ; @$(call run_sim,joint_est,dv/joint_est/joint_est.f,tb_joint_est,1)
