# SIMULATOR
# The runner fills the braces. The image in {cache} is compiled by the first run of a file list and reused by the others.
SIM             := poppy sim
SIM_RUN         := $(SIM) --threads 1 --cache {cache} -f {filelist} --top {top} --seed {seed}
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module {dut}
SIM_ERROR_REGEX := ^(ERROR|FATAL):|^[^ ]+:[0-9]+: error:|^poppy: error

# Messages of a source that does not compile or elaborate, as opposed to a failing run
SIM_BUILD_ERROR_REGEX := ^[^ ]+:[0-9]+: error:|^poppy: error

# SYNTHESIS LINT
ELAB_LINT        := gatesyn lint --rules chip --no-latches
ELAB_ERROR_REGEX := ^ERROR:

# SYNTHESIS
SYNTH         := gatesyn tools/synth.tcl
SYNTH_SUMMARY := python3 tools/synth_summary.py

# VERSIONS
TOOL_VERSIONS := poppy --version; gatesyn --version; laypnr -version; eqcheck --version

# LAYOUT
# The router takes the place of openroad in the stock flow, and the table script reads its reports.
LAYOUT_ROUTER := $(shell command -v laypnr)
LAYOUT_TABLE  := python3 tools/pnr_table.py
