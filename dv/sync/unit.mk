# =============================================================================
# unit.mk
# Synchronizer unit tests
# =============================================================================

TESTS += sync sync_random_state sync_first_path sync_spread sync_dispersive sync_cancel \
         sync_equal_taps sync_weak_first sync_prefix_profiles sync_pause sync_burst \
         sync_burst_long sync_exp_prefix

test-sync:                  ; @$(call run_sim,sync,dv/sync/sync.f,tb_sync,21)
test-sync_random_state:     ; @$(call run_sim,sync_random_state,dv/sync/sync.f,tb_sync,22,$(call random_state,22,ks_sync))
test-sync_first_path:       ; @$(call run_sim,sync_first_path,dv/sync/sync.f,tb_sync,23,+first_path)
test-sync_spread:           ; @$(call run_sim,sync_spread,dv/sync/sync.f,tb_sync,24,+spread)
test-sync_dispersive:       ; @$(call run_sim,sync_dispersive,dv/sync/sync.f,tb_sync,24,+dispersive)
test-sync_cancel:           ; @$(call run_sim,sync_cancel,dv/sync/sync.f,tb_sync,25,+cancel)
test-sync_equal_taps:       ; @$(call run_sim,sync_equal_taps,dv/sync/sync.f,tb_sync,26,+equal_taps)
test-sync_weak_first:       ; @$(call run_sim,sync_weak_first,dv/sync/sync.f,tb_sync,27,+weak_first)
test-sync_prefix_profiles:  ; @$(call run_sim,sync_prefix_profiles,dv/sync/sync.f,tb_sync,28,+prefix_profiles)
test-sync_pause:            ; @$(call run_sim,sync_pause,dv/sync/sync.f,tb_sync,26,+pause)
test-sync_burst:            ; @$(call run_sim,sync_burst,dv/sync/sync.f,tb_sync,27,+burst)
test-sync_burst_long:       ; @$(call run_sim,sync_burst_long,dv/sync/sync.f,tb_sync,28,+long_burst)
test-sync_exp_prefix:       ; @$(call run_sim,sync_exp_prefix,dv/sync/sync.f,tb_sync,28,+exp_prefix)
