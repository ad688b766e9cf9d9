UNIT_TESTS += test-demap

DEMAP_DIR   := $(ROOT)/dv/unit/demap
DEMAP_BUILD := $(BUILD)/demap
DEMAP_SEED  ?= 3
DEMAP_PKG   := $(DEMAP_BUILD)/rails6/dh_pkg.sv

.PHONY: test-demap

# The decision rails widened to 6 bits in a copy of the package, as the
# equalizer will carry them at 1024-QAM; the demapper is read unchanged
$(DEMAP_PKG): $(ROOT)/rtl/dh_pkg.sv
	@mkdir -p $(dir $@)
	@sed -e 's/logic signed \[4:0\] re;/logic signed [5:0] re;/' \
	     -e 's/logic signed \[4:0\] im;/logic signed [5:0] im;/' $< > $@
	@test $$(diff $< $@ | grep -c '^>') -eq 2 || { echo "test-demap: decision rails not found"; exit 1; }

# Random tables and decisions at every order, 1024-QAM on channel 0 and
# the lower orders in turn on channel 1, against the decoding rule
test-demap: $(DEMAP_PKG)
	@cd $(DEMAP_BUILD) && { echo $(DEMAP_PKG); sed 's|^|$(DEMAP_DIR)/|' $(DEMAP_DIR)/tb.f; } > tb.f && \
	  $(call sim_run,$(DEMAP_BUILD)/tb.f,,tb_demap,$(DEMAP_SEED),dh_demap,+seed=$(DEMAP_SEED)) > run.log 2>&1; \
	  status=$$?; tail -n 20 run.log; grep -q "TEST PASSED" run.log && exit $$status; exit 1
