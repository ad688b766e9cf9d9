UNIT_TESTS += test-rs

RS_DIR   := $(ROOT)/dv/unit/rs
RS_BUILD := $(BUILD)/rs
RS_SEED  ?= 1

.PHONY: test-rs test-rs-verilator mutant-rs

$(RS_BUILD)/vectors.txt: $(RS_DIR)/rs_vectors.py
	@mkdir -p $(RS_BUILD)
	python3 $< --out $@ --seed $(RS_SEED)

test-rs: $(RS_BUILD)/vectors.txt
	cd $(RS_BUILD) && $(call sim_run,$(RS_DIR)/tb.f,,tb_rs,$(RS_SEED),dh_rs,+vectors=$(RS_BUILD)/vectors.txt +seed=$(RS_SEED))

# The same testbench under Verilator, with line coverage in build/rs/coverage.dat
test-rs-verilator: $(RS_BUILD)/vectors.txt
	cd $(RS_BUILD) && verilator --binary --timing --assert --coverage-line --top-module tb_rs \
	  -F $(RS_DIR)/tb.f -Mdir $(RS_BUILD)/verilator -o tb_rs >/dev/null
	cd $(RS_BUILD) && ./verilator/tb_rs +verilator+seed+$(RS_SEED) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(RS_BUILD)/coverage.dat \
	  +vectors=$(RS_BUILD)/vectors.txt +seed=$(RS_SEED)

# A planted fault in a copy of the decoder must make the test fail. The fault
# lengthens the locator only when 2L < r, one of the classic Berlekamp-Massey slips.
RS_MUTANT := $(RS_BUILD)/mutant
mutant-rs: $(RS_BUILD)/vectors.txt
	rm -rf $(RS_MUTANT) && mkdir -p $(RS_MUTANT)/rtl/rs $(RS_MUTANT)/dv
	cp $(ROOT)/rtl/dh_pkg.sv $(RS_MUTANT)/rtl/
	cp $(ROOT)/rtl/rs/*.sv $(ROOT)/rtl/rs/rs.f $(RS_MUTANT)/rtl/rs/
	cp $(RS_DIR)/tb_rs.sv $(RS_MUTANT)/dv/
	printf '../rtl/dh_pkg.sv\n-F ../rtl/rs/rs.f\ntb_rs.sv\n' > $(RS_MUTANT)/dv/tb.f
	python3 $(RS_DIR)/rs_fault.py $(RS_MUTANT)/rtl/rs/dh_rs_keyeq.sv \
	  "1'b0} <= (DEGREE_W" "1'b0} < (DEGREE_W"
	cd $(RS_MUTANT) && if $(call sim_run,$(RS_MUTANT)/dv/tb.f,,tb_rs,$(RS_SEED),dh_rs,+vectors=$(RS_BUILD)/vectors.txt +seed=$(RS_SEED)) > $(RS_MUTANT)/sim.log 2>&1; \
	  then echo "planted fault survived"; exit 1; \
	  else echo "planted fault caught:"; grep -m 3 -i "error\|fatal" $(RS_MUTANT)/sim.log; fi
