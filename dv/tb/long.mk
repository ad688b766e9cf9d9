# Coverage of the runs outside CI
# Each run of COV_GAIN_RUNS is run in the coverage model and compared with the
# merge of make coverage and the runs of COV_GAIN_KEEP, which stay in CI but
# are not coverage runs. A run of LONG_TESTS belongs outside CI only while it
# adds no point here. Seeds and plusargs are those of each run's own target.
# A known failure stops at its closing $error before the model writes its
# counts, so the two runs that failed when this list was measured run to
# their end under the failing rule below, which takes a passing run too.
COV_GAIN_KEEP := closed_2 closed_mirror closed_mirror_2 pullin pullin_odd agc_step probe_mer_odd probe_dip
COV_GAIN_KEEP_FAILING := pullin_odd_4
COV_GAIN_FAILING      := pullin_odd_3
COV_GAIN_RUNS := $(foreach s,3 4 5 6 7 8,closed_$(s) closed_mirror_$(s)) pullin_2 pullin_3 pullin_4 pullin_odd_2 \
                 agc_step_2 agc_step_3 agc_step_4 probe_mer_odd_2 probe_dip_2 ser_edge_64 ser_edge_256 los_noise verilator
COV_SER_ARGS  := +es_n0_64=$$(python3 $(ROOT)/dv/scripts/qam_ser.py --order 64 --ser 1e-3) \
                 +es_n0_256=$$(python3 $(ROOT)/dv/scripts/qam_ser.py --order 256 --ser 1e-3)
COV_PATH_ARGS := +path_probe +trace_decim +trace_agc +trace_demap +trace_back

$(foreach s,$(ACQ_SEEDS),$(eval cov_run_closed_$(s) := $(s)51 +test=closed_loop@$(s) +trace_back +cycles=3000000))
$(foreach s,$(ACQ_SEEDS),$(eval cov_run_closed_mirror_$(s) := $(s)52 +test=closed_mirror@$(s) +trace_back +cycles=3000000))
$(foreach s,2 3 4,$(eval cov_run_pullin_$(s) := $(s)07 +test=acq_pullin@$(s) +trace_back +cycles=12000000))
$(foreach s,2 3 4,$(eval cov_run_pullin_odd_$(s) := $(s)08 +test=acq_pullin_odd@$(s) +trace_back +cycles=12000000))
cov_run_closed_mirror   := 52 +test=closed_mirror +trace_back +cycles=3000000
cov_run_pullin          := 107 +test=acq_pullin +trace_back +cycles=12000000
cov_run_pullin_odd      := 108 +test=acq_pullin_odd +trace_back +cycles=12000000
cov_run_agc_step        := 111 +test=agc_step +cycles=6800000 $(COV_PATH_ARGS)
cov_run_agc_step_2      := 131 +test=agc_step_2 +cycles=6800000 $(COV_PATH_ARGS)
cov_run_agc_step_3      := 133 +test=agc_step_3 +cycles=6800000 $(COV_PATH_ARGS)
cov_run_agc_step_4      := 139 +test=agc_step_4 +cycles=6800000 $(COV_PATH_ARGS)
cov_run_probe_mer_odd   := 161 +test=probe_mer_odd +trace_back +cycles=12000000
cov_run_probe_mer_odd_2 := 261 +test=probe_mer_odd@2 +trace_back +cycles=12000000
cov_run_probe_dip       := 163 +test=probe_dip +cycles=6800000 $(COV_PATH_ARGS)
cov_run_probe_dip_2     := 263 +test=probe_dip_2 +cycles=6800000 $(COV_PATH_ARGS)
cov_run_ser_edge_64     := 117 +test=ser_edge_64 +cycles=62000000 $(COV_SER_ARGS) $(COV_PATH_ARGS)
cov_run_ser_edge_256    := 117 +test=ser_edge_256 +cycles=62000000 $(COV_SER_ARGS) $(COV_PATH_ARGS)
cov_run_los_noise       := 114 +test=acq_los_noise +trace_back +cycles=7600000
# test-tb-verilator builds without coverage counters, so its trace run is measured here
cov_run_verilator       := 11 +test=trace +trace_eq +trace_decim +trace_agc +trace_interp +trace_derot +trace_demap +trace_back +trace_mf +cycles=20000

# KNOWN FAILURES
# The error limit lets the closing $error pass, so the run reaches $finish and
# writes its counts. It must end on TEST FAILED or TEST PASSED.
$(COV_BUILD)/failing/%/coverage.dat: $(COV_MODEL) $(TB_SRRC_SET)
	@rm -rf $(@D) && mkdir -p $(@D)
	@cd $(@D) && args="$(cov_run_$*)" && [ -n "$$args" ] && seed=$${args%% *} && \
	  $(COV_MODEL) $${args#* } $(TB_TRACE_ARGS) +verilator+seed+$$seed +verilator+rand+reset+2 +verilator+error+limit+10 \
	    +verilator+coverage+file+$(@D)/run.dat > run.log 2>&1; status=$$?; \
	  if [ $$status -ne 0 ] || ! grep -q -E "^TEST (PASSED|FAILED)" run.log || [ ! -s run.dat ]; then \
	    tail -n 20 run.log; echo "coverage run $* did not reach its end"; exit 1; fi; \
	  mv run.dat $@; echo "coverage run $*: $$(grep -m 1 '^test ' run.log), $$(grep -m 1 '^TEST ' run.log)"

.PHONY: coverage-gain

coverage-gain: $(COV_GAIN_KEEP:%=$(COV_BUILD)/run/%/coverage.dat) $(COV_GAIN_RUNS:%=$(COV_BUILD)/run/%/coverage.dat) \
               $(COV_GAIN_KEEP_FAILING:%=$(COV_BUILD)/failing/%/coverage.dat) $(COV_GAIN_FAILING:%=$(COV_BUILD)/failing/%/coverage.dat)
	@test -f $(COV_BUILD)/merged.dat || { echo "no $(COV_BUILD)/merged.dat: run make coverage first"; exit 1; }
	@python3 $(ROOT)/dv/scripts/coverage_gain.py --base $(COV_BUILD)/merged.dat --root $(ROOT) \
	  $(foreach r,$(COV_GAIN_KEEP),--keep $(r)=$(COV_BUILD)/run/$(r)/coverage.dat) \
	  $(foreach r,$(COV_GAIN_KEEP_FAILING),--keep $(r)=$(COV_BUILD)/failing/$(r)/coverage.dat) \
	  $(foreach r,$(COV_GAIN_RUNS),$(r)=$(COV_BUILD)/run/$(r)/coverage.dat) \
	  $(foreach r,$(COV_GAIN_FAILING),$(r)=$(COV_BUILD)/failing/$(r)/coverage.dat)
