# =============================================================================
# unit.mk
# FFT unit test
# =============================================================================

TESTS += fft

FFT_OUT := $(BUILD)/fft

# The simulation writes the symbols and bins, and NumPy checks them
test-fft:
	@rm -rf $(FFT_OUT) && mkdir -p $(FFT_OUT)
	@$(call run_sim,fft,dv/fft/fft.f,tb_fft,7,+outdir=$(FFT_OUT))
	@$(PYTHON) dv/fft/check_fft.py $(FFT_OUT) > $(FFT_OUT)/check.log 2>&1; \
	  rc=$$?; cat $(FFT_OUT)/check.log; \
	  if [ $$rc -ne 0 ]; then echo "FAIL fft (NumPy check, exit $$rc)"; exit 1; fi; \
	  echo "PASS fft (NumPy check)"
