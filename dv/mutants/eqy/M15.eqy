# M15: the idle flag reaches only the assertion a_capture_after_power of
# ks_joint_est, so the lags are all the estimator sees of the change

[gold]
read_slang --ignore-assertions --top joint_est_power_lags -f gold.f joint_est_power_lags.sv
prep -top joint_est_power_lags
memory_map

[gate]
read_slang --ignore-assertions --top joint_est_power_lags -f gate.f joint_est_power_lags.sv
prep -top joint_est_power_lags
memory_map

[collect *]
join *

# ABC folds the multipliers common to both designs, which SAT alone cannot
[strategy sby]
use sby
depth 10
engine abc pdr
