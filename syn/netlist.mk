# Equivalence of the synthesized and routed netlists with the RTL, and the gate-level run, all outside CI.
# The variables are recursive because the synthesis settings of the Makefile come after its includes.

.PHONY: equiv equiv-synth equiv-routed gate-sim gate-sim-one

EQUIV_DIR      = $(BUILD)/equiv
EQUIV_BUDGET_S ?= 3000
EQUIV_CLOCK    := i_clk
EQUIV_RESET    := i_rst_n=0

# Taps, fillers and decaps of the layout have no pins
EQUIV_NO_PINS  := TAPCELL_ASAP7_75t_R FILLERxp5_ASAP7_75t_R FILLER_ASAP7_75t_R \
                  DECAPx1_ASAP7_75t_R DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R DECAPx6_ASAP7_75t_R DECAPx10_ASAP7_75t_R

# The netlist of make pnr; another layout's can be given on the command line
ROUTED_NETLIST ?= $(BUILD)/pnr/results/asap7/$(TOP)/base/6_final.v

# EQUIVALENCE
equiv: equiv-synth equiv-routed

$(BUILD)/equiv/ref.v: $(wildcard $(RTL)/*.sv $(RTL)/*/*.sv $(RTL)/*.f $(RTL)/*/*.f)
	@mkdir -p $(@D)
	@$(call equiv_reference,$@,$(@D)/findings.txt,$(SYNTH_LIST),$(TOP),$(SYN_LIBS)) > $(@D)/ref.log 2>&1 \
	  || { cat $(@D)/ref.log; rm -f $@; exit 1; }

# The synthesized netlist is proved in place, with the stages of its own synthesis as hints
equiv-synth: $(BUILD)/equiv/ref.v
	@test -f $(SYN_DIR)/netlist.v && test -d $(SYN_DIR)/stages \
	  || { echo "equivalence: no synthesized netlist and stages in $(SYN_DIR); run make synth"; exit 1; }
	@test $(SYN_DIR) = $(BUILD)/syn || { echo "equivalence: the netlist must lie in $(BUILD)/syn"; exit 1; }
	@$(call equiv_run,$(BUILD),equiv/synth,equiv/ref.v,syn/netlist.v,syn/stages,$(TOP),$(EQUIV_CLOCK),$(EQUIV_RESET),$(EQUIV_BUDGET_S),-,$(SYN_LIBS))

# The routed netlist is copied beside the reference. The stages of make synth guide the search where
# they are present, and nothing in them is taken on trust.
equiv-routed: $(BUILD)/equiv/ref.v
	@test -f $(ROUTED_NETLIST) || { echo "equivalence: no routed netlist at $(ROUTED_NETLIST); run make pnr or set ROUTED_NETLIST"; exit 1; }
	@mkdir -p $(EQUIV_DIR)/routed && cp -L $(ROUTED_NETLIST) $(EQUIV_DIR)/routed/netlist.v
	@$(call equiv_run,$(BUILD),equiv/routed/routed,equiv/ref.v,equiv/routed/netlist.v,$(if $(wildcard $(SYN_DIR)/stages),syn/stages,-),$(TOP),$(EQUIV_CLOCK),$(EQUIV_RESET),$(EQUIV_BUDGET_S),$(EQUIV_NO_PINS),$(SYN_LIBS))

# GATE-LEVEL RUNS
# Top-level runs on the netlist of the whole block from X, the routed one where it exists. The netlist's
# top is renamed on a copy so that the RTL can run beside it in the testbench's stand-in, dh_tb_gate.
GATE_DIR     = $(BUILD)/gate
GATE_NETLIST ?= $(if $(wildcard $(ROUTED_NETLIST)),$(ROUTED_NETLIST),$(SYN_DIR)/netlist.v)
GATE_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# $(call gate_run,NAME,SEED,PLUSARGS)
gate_run = test -f $(GATE_NETLIST) || { echo "gate-level run: no netlist at $(GATE_NETLIST); run make synth"; exit 1; }; \
	test -n "$(filter %RVT_TT_201020.v,$(GATE_CELLS))" || { echo "gate-level run: no cell models in $(FLOW_HOME)"; exit 1; }; \
	mkdir -p $(GATE_DIR)/$(1) && cd $(GATE_DIR)/$(1) && \
	echo "gate-level run $(1) of $(GATE_NETLIST), log in $(GATE_DIR)/$(1)/run.log" && \
	sed -E '0,/^module[[:space:]]+$(TOP)[[:space:]]*\(/s//module $(TOP)_netlist(/' $(GATE_NETLIST) > netlist.v && \
	grep -q '^module $(TOP)_netlist(' netlist.v || { echo "gate-level run: no module $(TOP) in the netlist"; exit 1; }; \
	/usr/bin/time -f "%e s wall, %M KB" -o time.txt \
	  $(call sim_run_netlist,$(TB_DIR)/tb_gate.f,netlist.v $(TB_DPI),$(GATE_CELLS),dh_tb,$(2),$(3)) \
	  > run.log 2>&1; status=$$?; tail -n 8 run.log; cat time.txt; \
	grep -q "TEST PASSED" run.log && grep -q "^netlist: .* 0 mismatches, 0 with a control unknown after reset" run.log \
	  && exit $$status; exit 1

# The trace run, and the one-channel run that carries packets to the output port
gate-sim: $(TB_SRRC_SET)
	@$(call gate_run,trace,11,$(TB_TRACE_TEST) $(TB_TRACE_ARGS))

gate-sim-one: $(TB_SRRC_SET)
	@$(call gate_run,one,21,$(TB_ONE_TEST) $(TB_TRACE_ARGS))
