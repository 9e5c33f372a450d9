# ============================================================================
# synth.mk : synthesis, layout and equivalence targets
# ============================================================================

# FLOW_HOME names the OpenROAD-flow-scripts flow folder of the machine
ASAP7_DIR       = $(if $(FLOW_HOME),$(FLOW_HOME)/platforms/asap7,$(error FLOW_HOME is not set))
ASAP7_LIB_DIR   = $(ASAP7_DIR)/lib/NLDM

SYNTH_CMD      := gatesyn
PNR_EXE         = $(shell command -v laypnr)
EQUIV_CMD      := eqcheck

SYNTH_BUILDS   ?= default
SYNTH_TOPS     ?= etm_adm etm_dsc etm_qtb etm_sch etm_deq etm_tok etm_whl etm_cfg etm_sts etm_top
SYNTH_THREADS  ?= 4
SYNTH_DIR      := build/synth
# Levels of instances counted in instances.txt by synth and synth-one, when
# set. Such a run keeps its modules, so its netlist and slack are not those
# of the flat run.
SYNTH_REPORT_DEPTH ?=
# Modules that synthesis of a top keeps as their own, with the ports of their
# text and no logic across them. Merged with the pointers around it, the
# scheduler's port select left its candidate group registers undecided in
# the equivalence of the RTL to the synthesized netlist.
SYNTH_KEEP_etm_sch ?= etm_sch_port_select

# Units laid out one at a time, each at the reduced build. The scheduler's
# subscriber RAMs are macros only at s256_q4_d4k_rf.
PNR_UNITS      ?= etm_adm etm_dsc etm_qtb etm_sch etm_deq etm_tok etm_whl etm_cfg etm_sts
PNR_TOP        ?= etm_deq
PNR_BUILD_etm_sch ?= s256_q4_d4k_rf
PNR_BUILD      ?= $(or $(PNR_BUILD_$(PNR_TOP)),s256_q4_d4k)
PNR_CORES      ?= 3
PNR_ROOT       := build/pnr

# A unit instantiated with other parameter values than its own is laid out
# once for each set, in a folder named by the values (etm_whl__NUM_NODES_1024).
# At s256_q4_d4k the queue-level and group-level wheels have 1,024 and 512
# nodes, and etm_whl itself has 256.
PNR_VARIANTS   ?= etm_whl:NUM_NODES=1024 etm_whl:NUM_NODES=512
PNR_PARAMETERS ?=
PNR_NAME        = $(PNR_TOP)$(foreach parameter,$(PNR_PARAMETERS),__$(subst =,_,$(parameter)))
PNR_DIR         = $(PNR_ROOT)/$(PNR_NAME)
PNR_VARIANT_NAMES = $(foreach variant,$(PNR_VARIANTS),$(firstword $(subst :, ,$(variant)))$(foreach \
                    parameter,$(subst $(comma), ,$(word 2,$(subst :, ,$(variant)))),__$(subst =,_,$(parameter))))
comma          := ,
# Wall-clock limit of one layout. The scheduler's layout steps of about
# 310,000 cells took 57 minutes on four cores beside other jobs, and the
# 60-minute limit stopped one such layout in its last step, so on the three
# cores of make pnr it gets three hours.
PNR_MINUTES    ?= 60
PNR_MINUTES_etm_sch ?= 180

# Clock tree skew bound in ps. Left to itself the tree builder put the
# registers of etm_dsc and etm_whl up to 400 ps behind their register files
# (latency 340 to 760 ps), and a registered output under the unit budgets
# has 600 ps for the tree and its register.
PNR_CTS_MAX_SKEW ?= 50
PNR_CTS_ARGS    = -sink_clustering_enable -repair_clock_nets -max_skew $(PNR_CTS_MAX_SKEW)

# Timing repair on the extracted routed layout, after detailed routing
PNR_ROUTE_HOOK := $(CURDIR)/tools/pnr_route_repair.tcl

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
# Slow corner RVT cells first, since the first library sets the time unit (ps)
SYNTH_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/fakeregfile_64x64.lib

# Same list as DONT_USE_CELLS of the platform
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
# Units not yet in rtl/etm.f are picked up from rtl/ directly
SYNTH_LISTED    = $(filter rtl/%.v,$(shell cat rtl/etm.f rtl/etm_asap7.f))
SYNTH_EXTRA     = $(filter-out $(SYNTH_LISTED),$(wildcard rtl/etm_*.v))
SYNTH_LISTS     = rtl/build/$(1).f rtl/etm_asap7.f rtl/etm.f


# ----------------------------------------------------------------------------
# One synthesis run: $(1) top, $(2) build, $(3) output folder, $(4) stages,
# $(5) depth of the instance report (none when empty), $(6) modules kept as
# black boxes, $(7) parameters of the top (NAME=VALUE)
# ----------------------------------------------------------------------------
define synth_run
mkdir -p $(3) && \
SYNTH_TOP='$(1)' \
SYNTH_OUT='$(3)' \
SYNTH_FILE_LISTS='$(call SYNTH_LISTS,$(2))' \
SYNTH_SOURCES='$(SYNTH_EXTRA)' \
SYNTH_LIBS='$(SYNTH_LIBS)' \
SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
SYNTH_SDC='syn/etm.sdc' \
SYNTH_THREADS='$(SYNTH_THREADS)' \
SYNTH_TIE_LOW='TIELOx1_ASAP7_75t_R L' \
SYNTH_TIE_HIGH='TIEHIx1_ASAP7_75t_R H' \
SYNTH_STAGES='$(4)' \
SYNTH_REPORT_DEPTH='$(5)' \
SYNTH_BLACKBOXES='$(6)' \
SYNTH_PARAMETERS='$(7)' \
SYNTH_KEEP='$(SYNTH_KEEP_$(1))' \
$(SYNTH_CMD) tools/synth.tcl > $(3)/synth.log 2>&1 && \
{ ! grep -n 'SDC-002' $(3)/synth.log || { echo "constraints that did not run, see $(3)/synth.log"; false; }; }
endef

.PHONY: synth synth-one synth-summary pnr pnr-one pnr-flow pnr-equiv pnr-top

# ----------------------------------------------------------------------------
# Synthesis of every unit and the top at each build
# ----------------------------------------------------------------------------
# One make goal a run, so that a failed run stops the target with its error
SYNTH_RUNS := $(foreach build,$(SYNTH_BUILDS),$(foreach top,$(SYNTH_TOPS),synth-run/$(build)/$(top)))

synth: $(SYNTH_RUNS)
	@$(MAKE) --no-print-directory synth-summary

# synth-run/BUILD/TOP names no file, so each run is made on every call
synth-run/%:
	@echo "synth $(notdir $*) $(patsubst %/,%,$(dir $*))"
	@rm -f $(SYNTH_DIR)/$*/summary.txt
	@$(call synth_run,$(notdir $*),$(patsubst %/,%,$(dir $*)),$(SYNTH_DIR)/$*,,$(SYNTH_REPORT_DEPTH)) \
	  || { echo "synth $* failed, see $(SYNTH_DIR)/$*/synth.log"; exit 1; }
	@test -s $(SYNTH_DIR)/$*/summary.txt \
	  || { echo "synth $* wrote no summary, see $(SYNTH_DIR)/$*/synth.log"; exit 1; }

synth-one: synth-run/$(SYNTH_ONE_BUILD)/$(SYNTH_ONE_TOP)

synth-summary:
	@{ printf '%-12s %-10s %8s %8s %6s %12s %10s %10s\n' \
	    build top cells regs macros area slack_est slack_ideal; \
	  for build in $(SYNTH_BUILDS); do \
	    for top in $(SYNTH_TOPS); do \
	      file=$(SYNTH_DIR)/$$build/$$top/summary.txt; \
	      if [ -s $$file ]; then \
	        printf '%-12s %s\n' $$build "$$(cat $$file)"; \
	      else \
	        printf '%-12s %-10s failed\n' $$build $$top; \
	      fi; \
	    done; \
	  done; } | tee $(SYNTH_DIR)/summary.txt
	@! grep -q ' failed$$' $(SYNTH_DIR)/summary.txt

# ----------------------------------------------------------------------------
# Layout of every unit, one at a time
# ----------------------------------------------------------------------------
# Every unit and variant is laid out and reported, then the assembled top is
# timed, and the target fails if any one does
pnr:
	@mkdir -p $(PNR_ROOT); rm -f $(PNR_ROOT)/summary.txt; failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-one PNR_TOP=$$unit || failed="$$failed $$unit"; \
	  cat $(PNR_ROOT)/$$unit/result.txt >> $(PNR_ROOT)/summary.txt; \
	done; \
	for variant in $(PNR_VARIANTS); do \
	  unit=$${variant%%:*}; parameters=$$(echo $${variant#*:} | tr , ' '); \
	  $(MAKE) --no-print-directory pnr-one PNR_TOP=$$unit PNR_PARAMETERS="$$parameters" \
	    || failed="$$failed $$variant"; \
	  cat $(PNR_ROOT)/$$unit$$(for p in $$parameters; do printf '__%s' "$$(echo $$p | tr = _)"; done)/result.txt \
	    >> $(PNR_ROOT)/summary.txt; \
	done; \
	$(MAKE) --no-print-directory pnr-top || failed="$$failed etm_top"; \
	cat $(TOP_DIR)/result.txt >> $(PNR_ROOT)/summary.txt; \
	echo; cat $(PNR_ROOT)/summary.txt; \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi

# Layout, equivalence of the routed netlist, then the report that judges both
pnr-one:
	@rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR); \
	$(MAKE) --no-print-directory pnr-flow && \
	  { $(MAKE) --no-print-directory pnr-equiv; echo $$? > $(PNR_DIR)/equiv.status; }; \
	python3 syn/layout_report.py --unit $(PNR_NAME) --build $(PNR_BUILD) \
	  --logs $(PNR_LOGS) --reports $(PNR_REPORTS) --equiv-status $(PNR_DIR)/equiv.status \
	  --target 'make pnr-one PNR_TOP=$(PNR_TOP)$(if $(PNR_PARAMETERS), PNR_PARAMETERS=$(PNR_PARAMETERS))' \
	  > $(PNR_DIR)/result.txt; \
	status=$$?; cat $(PNR_DIR)/result.txt; exit $$status

PNR_NETLIST  = $(PNR_DIR)/synth/$(PNR_TOP).v
PNR_WORK     = $(abspath $(PNR_DIR)/flow)
PNR_RESULTS  = $(PNR_WORK)/results/asap7/$(PNR_TOP)/base
PNR_LOGS     = $(PNR_WORK)/logs/asap7/$(PNR_TOP)/base
PNR_REPORTS  = $(PNR_WORK)/reports/asap7/$(PNR_TOP)/base

pnr-flow:
	@echo "synth $(PNR_TOP) $(PNR_BUILD) for layout"
	@$(call synth_run,$(PNR_TOP),$(PNR_BUILD),$(PNR_DIR)/synth,1,,,$(PNR_PARAMETERS))
	@rm -rf $(PNR_WORK) && mkdir -p $(PNR_WORK)
	@echo "layout $(PNR_TOP) $(PNR_BUILD) on $(PNR_CORES) cores"
	@timeout $(or $(PNR_MINUTES_$(PNR_TOP)),$(PNR_MINUTES))m $(MAKE) -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  DESIGN_NAME=$(PNR_TOP) \
	  WORK_HOME=$(PNR_WORK) \
	  OPENROAD_EXE=$(PNR_EXE) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
	  NUM_CORES=$(PNR_CORES) \
	  CTS_ARGS='$(PNR_CTS_ARGS)' \
	  POST_DETAIL_ROUTE_TCL=$(PNR_ROUTE_HOOK) \
	  > $(PNR_DIR)/flow.log 2>&1

# Equivalence in two steps, both of which must pass. The RTL is proved equal
# to the synthesized netlist with the synthesis stages as hints. The
# synthesized netlist is then proved equal to the routed one in one job for
# each instance PNR_EQUIV_DEPTH levels deep, with the registers paired by name
# and every register outside the instance a free input. The scheduler's routed
# netlist, checked whole against the RTL, ended undecided.
# The checker wants its inputs one folder below where it runs.
PNR_EQUIV          = $(PNR_DIR)/equiv
PNR_EQUIV_BUDGET  ?= 1800
PNR_EQUIV_DEPTH   ?= 2
PNR_PART_BUDGET   ?= 1200
PNR_PART_TOTAL    ?= 3600
PNR_PART_PARALLEL ?= $(PNR_CORES)
PNR_PART_SOLO     ?= 150000
EQUIV_LIBRARIES    = [$(shell printf "'%s', " $(SYNTH_LIBS) | sed 's/, $$//')]

pnr-equiv:
	@rm -rf $(PNR_EQUIV) && mkdir -p $(PNR_EQUIV)/synth/in
	@cp $(PNR_NETLIST) $(PNR_EQUIV)/synth/in/synth.v
	@cp -r $(PNR_DIR)/synth/stages $(PNR_EQUIV)/synth/in/stages
	@$(SYNTH_CMD) ref --top $(PNR_TOP) $(addprefix --lib ,$(SYNTH_LIBS)) $(addprefix -G ,$(PNR_PARAMETERS)) \
	  --findings $(PNR_EQUIV)/synth/in/ref.findings -o $(PNR_EQUIV)/synth/in/ref.v \
	  $(addprefix -f ,$(call SYNTH_LISTS,$(PNR_BUILD))) $(SYNTH_EXTRA) \
	  > $(PNR_EQUIV)/synth/ref.log 2>&1
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/synth.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(PNR_TOP)'"; \
	   echo "verilog_design2_top: '$(PNR_TOP)'"; \
	   echo "liberty_files: $(EQUIV_LIBRARIES)"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk']"; \
	   echo "hints: ['in/stages']"; \
	   echo "report_json: 'equiv.json'"; \
	   echo "log_file: 'equiv.log'"; \
	   echo "budget_wall_s: $(PNR_EQUIV_BUDGET)"; \
	   echo "threads: $(PNR_CORES)"; } > $(PNR_EQUIV)/synth/job.yaml
	@echo "equivalence of $(PNR_TOP): RTL to synthesized netlist"
	@cd $(PNR_EQUIV)/synth && $(EQUIV_CMD) --config job.yaml > equiv.out 2>&1; \
	  echo $$? > $(abspath $(PNR_EQUIV))/synth.status; tail -n 1 equiv.out
	@echo "equivalence of $(PNR_TOP): synthesized to routed netlist by parts"
	@python3 tools/equiv_parts.py --golden $(PNR_NETLIST) --candidate $(PNR_RESULTS)/6_final.v \
	  $(addprefix --lib ,$(SYNTH_LIBS)) --depth $(PNR_EQUIV_DEPTH) --out $(PNR_EQUIV)/parts \
	  --run $(EQUIV_CMD) --parallel $(PNR_PART_PARALLEL) --budget $(PNR_PART_BUDGET) \
	  --solo-gates $(PNR_PART_SOLO) --total $(PNR_PART_TOTAL) > $(PNR_EQUIV)/parts.log 2>&1; \
	  echo $$? > $(PNR_EQUIV)/parts.status; grep -E '^(FAULT|all )' $(PNR_EQUIV)/parts.log
	@test "$$(cat $(PNR_EQUIV)/synth.status)" = 0 && test "$$(cat $(PNR_EQUIV)/parts.status)" = 0

# ----------------------------------------------------------------------------
# Timing of the top assembled from the unit layouts
# ----------------------------------------------------------------------------
# The top's own logic is synthesized with every unit a black box, then linked
# with the routed netlist and parasitics of each unit's layout under its
# instance. PNR_ROOT_<unit> names the layout folder of one unit for a trial
# (PNR_ROOT_etm_whl__NUM_NODES_1024 for a variant).
# A missing layout, a port or parameter that does not match, or a negative
# slack fails the target, after what is there has been timed.
TOP_DESIGN     := etm_top
TOP_BUILD      ?= s256_q4_d4k
TOP_DIR        := $(PNR_ROOT)/$(TOP_DESIGN)
TOP_ASSEMBLY   := $(TOP_DIR)/assembly
TOP_REPORTS    := $(TOP_DIR)/reports
# Fast corner libraries, by their names beside the slow ones
TOP_BC_LIBS     = $(subst _SS_,_FF_,$(SYNTH_LIBS))

pnr-top:
	@rm -rf $(TOP_DIR) && mkdir -p $(TOP_ASSEMBLY) $(TOP_REPORTS)
	@echo "synth $(TOP_DESIGN) $(TOP_BUILD) with the units as black boxes"
	@$(call synth_run,$(TOP_DESIGN),$(TOP_BUILD),$(TOP_DIR)/glue,,,$(PNR_UNITS)) \
	  || { echo "synth $(TOP_DESIGN) failed, see $(TOP_DIR)/glue/synth.log"; exit 1; }
	@python3 syn/top_assemble.py --glue $(TOP_DIR)/glue/$(TOP_DESIGN).v --out $(TOP_ASSEMBLY) \
	  --root $(PNR_ROOT) --rtl rtl \
	  $(foreach unit,$(PNR_UNITS),--build $(unit)=$(or $(PNR_BUILD_$(unit)),$(TOP_BUILD))) \
	  $(foreach layout,$(PNR_UNITS) $(PNR_VARIANT_NAMES), \
	    $(if $(PNR_ROOT_$(layout)),--unit-root $(layout)=$(PNR_ROOT_$(layout)))) \
	  > $(TOP_DIR)/assembly.log; echo $$? > $(TOP_ASSEMBLY)/status
	@for corner in WC BC; do \
	  echo "timing $(TOP_DESIGN) from the unit layouts at $$corner"; \
	  ( cd $(TOP_DIR) && \
	    TOP_DESIGN='$(TOP_DESIGN)' \
	    TOP_CORNER=$$corner \
	    TOP_LIBS="$$( [ $$corner = WC ] && echo '$(SYNTH_LIBS)' || echo '$(TOP_BC_LIBS)' )" \
	    TOP_NETLISTS="$$(cat $(abspath $(TOP_ASSEMBLY))/netlists.txt)" \
	    TOP_PARASITICS="$$(cat $(abspath $(TOP_ASSEMBLY))/parasitics.txt)" \
	    TOP_SDC='$(CURDIR)/syn/etm.sdc' \
	    TOP_REPORTS='$(abspath $(TOP_REPORTS))' \
	    TOP_BOXES="$$(grep -l '^FAULT .*no layout' $(abspath $(TOP_ASSEMBLY))/units.txt)" \
	    timeout $(PNR_MINUTES)m $(PNR_EXE) -exit $(CURDIR)/syn/top_timing.tcl \
	      > timing_$$corner.log 2>&1; \
	    echo $$? > $(abspath $(TOP_REPORTS))/status_$$corner ); \
	done
	@python3 syn/layout_report.py --top $(TOP_DESIGN) --build $(TOP_BUILD) \
	  --assembly $(TOP_ASSEMBLY) --reports $(TOP_REPORTS) \
	  --target 'make pnr-top' > $(TOP_DIR)/result.txt; \
	status=$$?; cat $(TOP_DIR)/result.txt; exit $$status
