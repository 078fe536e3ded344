# Commands of the team's simulator, synthesis, layout and equivalence tools

SIM          ?= poppy sim
SIM_FLAGS    ?= --check on
SIM_VERILATE ?= poppy verilate
SYN          ?= gatesyn
ELAB_LINT     = $(SYN) lint --rules chip --no-latches
EQ           ?= eqcheck
PNR_EXE      ?= /usr/local/bin/laypnr

# sim_run: top, file list, extra sources, seed
sim_run = $(SIM) $(SIM_FLAGS) -f $(2) $(3) --top $(1) --seed $(4)

# synth_run: top, file list, constraints, output folder, and the top's parameters as
# pairs of name and value
synth_run = tools/synth.sh $(1) $(2) $(3) $(4) $(call synth_params,$(5))

# synth_params: pairs of name and value as parameters of the top
synth_params = $(if $(1),-G $(word 1,$(1))=$(word 2,$(1)) $(call synth_params,$(wordlist 3,$(words $(1)),$(1))))

# synth_run_full: as synth_run, at the highest effort, for the full-size design, with the
# worst paths from the registers of the fifth argument and the rated period in ps as the sixth
synth_run_full = tools/synth.sh --from "$(5)" --clock "$(6)" $(1) $(2) $(3) $(4) --effort 4

# synth_paths_run: top, file list, constraints, output folder, margin in ps, register
# patterns of the first group, margin in ps, start registers and where they reach
synth_paths_run = tools/synth_paths.sh $(1) $(2) $(3) $(4) $(5) "$(6)" $(7) "$(8)" "$(9)"

# pnr_run: unit, file list, output folder, rated period in ps (synthesis, layout, corners,
# equivalence)
pnr_run = tools/pnr.sh $(1) $(2) $(3) $(4)
