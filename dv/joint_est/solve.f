-f rtl/common/common.f
-f rtl/joint_est/joint_est.f
dv/joint_est/tb_solve.sv
