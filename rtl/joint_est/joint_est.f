rtl/joint_est/ks_joint_est_pkg.sv
rtl/joint_est/ks_joint_est_cmul.sv
rtl/joint_est/ks_joint_est_power.sv
rtl/joint_est/ks_joint_est_banks.sv
rtl/joint_est/ks_joint_est_sdf.sv
rtl/joint_est/ks_joint_est_engine.sv
rtl/joint_est/ks_joint_est_feed.sv
rtl/joint_est/ks_joint_est_combine.sv
rtl/joint_est/ks_joint_est_edges.sv
rtl/joint_est/ks_joint_est_gram.sv
rtl/joint_est/ks_joint_est_window.sv
rtl/joint_est/ks_joint_est_solve.sv
rtl/joint_est/ks_joint_est_writer.sv
rtl/joint_est/ks_joint_est.sv
