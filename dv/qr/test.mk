# QR unit tests: lint, the exhaustive rsqrt, the multiplier alone, the unit against the model at
# full rate, with gaps, markers and flushes, and the floating-point accuracy bound of the
# specification

QR_BUILD := $(BUILD)/qr
QR_RTL := $(shell cat rtl/lsd_qr.f)
QR_VFLAGS := --binary --timing --assert -Wall --x-assign unique --x-initial unique --build-jobs 2
QR_RUN := +verilator+rand+reset+2
QR_GEN := $(PYTHON) dv/qr/gen_qr_vectors.py
QR_MUL_SRC := rtl/lsd_pkg.sv rtl/lsd_qr_pkg.sv rtl/lsd_qr_mul.sv dv/qr/tb_qr_mul_set.sv \
  dv/qr/tb_qr_mul.sv

TESTS += qr_lint qr_rsqrt qr_mul qr_mul_limit qr_unit qr_unit_gaps qr_bound

.PHONY: test-qr_lint test-qr_rsqrt test-qr_mul test-qr_mul_limit test-qr_unit test-qr_unit_gaps \
  test-qr_bound

$(QR_BUILD)/unit/tb: $(QR_RTL) rtl/lsd_qr.f dv/qr/tb_qr.sv dv/qr/lint.vlt
	@mkdir -p $(QR_BUILD)
	$(VERILATOR) $(QR_VFLAGS) -Mdir $(QR_BUILD)/unit -o tb dv/qr/lint.vlt -f rtl/lsd_qr.f \
	  dv/qr/tb_qr.sv --top-module tb_qr

$(QR_BUILD)/rsqrt/tb: rtl/lsd_pkg.sv rtl/lsd_qr_pkg.sv rtl/lsd_rsqrt_table.sv rtl/lsd_rsqrt.sv \
    dv/qr/tb_rsqrt.sv dv/qr/lint.vlt
	@mkdir -p $(QR_BUILD)
	$(VERILATOR) $(QR_VFLAGS) -Mdir $(QR_BUILD)/rsqrt -o tb dv/qr/lint.vlt rtl/lsd_pkg.sv \
	  rtl/lsd_qr_pkg.sv rtl/lsd_rsqrt_table.sv rtl/lsd_rsqrt.sv dv/qr/tb_rsqrt.sv \
	  --top-module tb_rsqrt

$(QR_BUILD)/mul/tb: $(QR_MUL_SRC) dv/qr/lint.vlt
	@mkdir -p $(QR_BUILD)
	$(VERILATOR) $(QR_VFLAGS) -Mdir $(QR_BUILD)/mul -o tb dv/qr/lint.vlt $(QR_MUL_SRC) \
	  --top-module tb_qr_mul

# Both unit tests share one model, built first under a lock for the reason given in the core tests
QR_LOCKED_MAKE := flock $(QR_BUILD)/unit.lock $(MAKE) --no-print-directory $(QR_BUILD)/unit/tb

TEST_MODELS += qr-model

.PHONY: qr-model
qr-model:
	@mkdir -p $(QR_BUILD)
	-@$(QR_LOCKED_MAKE) >$(QR_BUILD)/unit_model.log 2>&1

test-qr_unit test-qr_unit_gaps: | qr-model

# The generated table must match its generator
test-qr_lint:
	@mkdir -p $(QR_BUILD)
	@dv/scripts/run_test.sh qr_lint bash -c '\
	  $(VERILATOR) --lint-only -Wall dv/qr/lint.vlt -f rtl/lsd_qr.f --top-module lsd_qr && \
	  $(SLANG) -f rtl/lsd_qr.f --top lsd_qr && \
	  $(PYTHON) dv/scripts/gen_rsqrt_table.py $(QR_BUILD)/lsd_rsqrt_table.sv && \
	  diff rtl/lsd_rsqrt_table.sv $(QR_BUILD)/lsd_rsqrt_table.sv'

test-qr_rsqrt:
	@mkdir -p $(QR_BUILD)
	@dv/scripts/run_test.sh qr_rsqrt bash -c '\
	  $(MAKE) --no-print-directory $(QR_BUILD)/rsqrt/tb && \
	  $(QR_GEN) --seed 3 --rsqrt $(QR_BUILD)/rsqrt.cases && \
	  $(QR_BUILD)/rsqrt/tb $(QR_RUN) +cases=$(QR_BUILD)/rsqrt.cases'

# The four shipped multipliers on corners and random pairs, and small ones on every pair, all
# under random stage enables. The testbench is linted by slang too.
test-qr_mul:
	@mkdir -p $(QR_BUILD)
	@dv/scripts/run_test.sh qr_mul bash -c '\
	  $(MAKE) --no-print-directory $(QR_BUILD)/mul/tb && \
	  $(SLANG) $(QR_MUL_SRC) --top tb_qr_mul -Werror && \
	  $(QR_BUILD)/mul/tb $(QR_RUN)'

# Widths past the multiplier's limit must be refused at elaboration, with the reason
test-qr_mul_limit:
	@mkdir -p $(QR_BUILD)
	@dv/scripts/run_test.sh qr_mul_limit bash -c '\
	  ! $(VERILATOR) --lint-only -Wall dv/qr/lint.vlt $(QR_MUL_SRC) --top-module tb_qr_mul \
	    -GLIMIT=1 > $(QR_BUILD)/mul_limit.log 2>&1 && \
	  grep -q "Y_W rounded up to even must not exceed X_W + 1" $(QR_BUILD)/mul_limit.log && \
	  echo "PASS: widths past the limit are refused"'

# Back-to-back for the first half, then random gaps; two flushes among back-to-back matrices
test-qr_unit:
	@mkdir -p $(QR_BUILD)
	@dv/scripts/run_test.sh qr_unit bash -c '\
	  $(QR_LOCKED_MAKE) && \
	  $(QR_GEN) --seed 1 --count 1000 --flushes 2 \
	    --stim $(QR_BUILD)/unit.stim --expect $(QR_BUILD)/unit.expect && \
	  $(QR_BUILD)/unit/tb $(QR_RUN) +stim=$(QR_BUILD)/unit.stim +expect=$(QR_BUILD)/unit.expect'

test-qr_unit_gaps:
	@mkdir -p $(QR_BUILD)
	@dv/scripts/run_test.sh qr_unit_gaps bash -c '\
	  $(QR_LOCKED_MAKE) && \
	  $(QR_GEN) --seed 2 --count 600 --flushes 4 --gap-from 100 --max-gap 70 \
	    --stim $(QR_BUILD)/gaps.stim --expect $(QR_BUILD)/gaps.expect && \
	  $(QR_BUILD)/unit/tb $(QR_RUN) +stim=$(QR_BUILD)/gaps.stim +expect=$(QR_BUILD)/gaps.expect'

test-qr_bound:
	@dv/scripts/run_test.sh qr_bound $(QR_GEN) --seed 4 --bound 3000
