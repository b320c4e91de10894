# =============================================================================
# unit.mk
# Joint estimator unit tests
# =============================================================================

TESTS += joint_est joint_est_checks joint_est_offset joint_est_window joint_est_placement \
         joint_est_low_snr joint_est_solve

test-joint_est:           ; @$(call run_sim,joint_est,dv/joint_est/joint_est.f,tb_joint_est,1)
test-joint_est_checks:    ; @$(call run_sim,joint_est_checks,dv/joint_est/joint_est.f,tb_joint_est,3,+test=checks)
test-joint_est_offset:    ; @$(call run_sim,joint_est_offset,dv/joint_est/joint_est.f,tb_joint_est,4,+test=offset)
test-joint_est_window:    ; @$(call run_sim,joint_est_window,dv/joint_est/joint_est.f,tb_joint_est,5,+test=window)
test-joint_est_placement: ; @$(call run_sim,joint_est_placement,dv/joint_est/joint_est.f,tb_joint_est,6,+test=placement)
test-joint_est_low_snr:   ; @$(call run_sim,joint_est_low_snr,dv/joint_est/joint_est.f,tb_joint_est,7,+test=low_snr)
test-joint_est_solve:     ; @$(call run_sim,joint_est_solve,dv/joint_est/solve.f,tb_solve,2)
