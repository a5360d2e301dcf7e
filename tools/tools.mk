# Tool commands of the flow. The Makefile and scripts/ see only these variables.
#
# Templates are filled in by the scripts: {root} the tree being tested, {files}
# a file list, {top} a top module, {seed}, {args} plusargs, {dir} the run folder,
# {build} a build folder that tests of one testbench share, {build_jobs} the
# compile jobs of that build, {status} a file the simulator writes at the end.

# Simulator (Poppy). A run that did not build leaves "refused" in the status file.
SIM_TEAM_RUN      = poppy sim --timescale 1ns/1ps -F {files} --top {top} --seed {seed} \
                    --status {status} --status-ended {args}
SIM_TEAM_REFUSED  = ^refused
SIM_TEAM_ERRORS   = ^(ERROR|FATAL):

# Random register values at the start of a team simulator run, for one module
# and its children: $(call SIM_RANDOM_START,seed,module) in a test's plusargs
SIM_RANDOM_START  = --two-state=random:$(1) --two-state-module $(2)

# A test may also name the team simulator itself
SIM_POPPY_RUN     = $(SIM_TEAM_RUN)
SIM_POPPY_REFUSED = $(SIM_TEAM_REFUSED)
SIM_POPPY_ERRORS  = $(SIM_TEAM_ERRORS)

# Verilator binary build of the same testbench, from random register values.
# ZERODLY is off because testbench delays come from plusargs. The C++ is built
# at -O0: on the time unit's testbench that took 46 s of CPU against 155 s at
# the default -Os, and the run went from 4 s to 17 s, so short tests gain.
VERILATOR_OPTS = --binary --timing --assert --timescale 1ns/1ps --x-assign unique \
                 --x-initial unique -Wno-ZERODLY
VERILATOR_CXX  = -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 \
                 -f $(CURDIR)/tools/verilated_cache.mk"
SIM_VERILATOR_BUILD = verilator $(VERILATOR_OPTS) -j {build_jobs} $(VERILATOR_CXX) \
                      {root}/lint/waivers.vlt -F {files} --top-module {top} \
                      -Mdir {build} -o sim
SIM_VERILATOR_RUN     = {build}/sim +verilator+seed+{seed} +verilator+rand+reset+2 {args}
SIM_VERILATOR_ERRORS  = ^%(Error|Fatal)

# Coverage build: line and branch coverage and the counts of cover properties.
# coverage.vlt leaves the testbench files uncounted, and files.f adds the
# coverage-only cover points. The top-level runs spend their time in the RTL,
# which -O0 made several times slower, so the model is built at -O1 apart
# from its first file (see verilated_opt.mk).
VERILATOR_COV_CXX = -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
                    -f {root}/tools/verilated_opt.mk -f $(CURDIR)/tools/verilated_cache.mk"
SIM_VCOV_BUILD  = verilator $(VERILATOR_OPTS) --coverage-line --coverage-user -j {build_jobs} \
                  $(VERILATOR_COV_CXX) {root}/lint/waivers.vlt {root}/dv/coverage/coverage.vlt \
                  -F {files} -F {root}/dv/coverage/files.f --top-module {top} \
                  -Mdir {build} -o sim
SIM_VCOV_RUN    = $(SIM_VERILATOR_RUN) +verilator+coverage+file+{dir}/coverage.dat
SIM_VCOV_ERRORS = $(SIM_VERILATOR_ERRORS)

# Compiler cache for the Verilator runtime objects (see verilated_cache.mk),
# kept in the build folder so that it needs no home directory
CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_DIR

# Coverage data: merge, lcov file and annotated sources
COV_MERGE_CMD    = verilator_coverage --write {out} {inputs}
COV_INFO_CMD     = verilator_coverage --write-info {out} {input}
COV_ANNOTATE_CMD = verilator_coverage --annotate {dir} --annotate-min 1 {input}

# Lint
CHECK_VERILATOR_CMD  = verilator --lint-only -Wall {root}/lint/waivers.vlt -F {files} \
                       --top-module {top}
CHECK_VERILATOR_FAIL = ^%(Warning|Error)
CHECK_SLANG_CMD      = slang -q -F {files} --top {top}
CHECK_SLANG_FAIL     = (warning|error):

# Elaboration check (gatesyn)
CHECK_ELAB_CMD  = gatesyn lint --top {top} --rules chip --no-latches \
                  --blackbox cpg_clock_gate -F {files}
CHECK_ELAB_FAIL = ^ERROR:

export SIM_TEAM_RUN SIM_TEAM_REFUSED SIM_TEAM_ERRORS
export SIM_POPPY_RUN SIM_POPPY_REFUSED SIM_POPPY_ERRORS
export SIM_VERILATOR_BUILD SIM_VERILATOR_RUN SIM_VERILATOR_ERRORS
export SIM_VCOV_BUILD SIM_VCOV_RUN SIM_VCOV_ERRORS
export COV_MERGE_CMD COV_INFO_CMD COV_ANNOTATE_CMD
export CHECK_VERILATOR_CMD CHECK_VERILATOR_FAIL CHECK_SLANG_CMD CHECK_SLANG_FAIL
export CHECK_ELAB_CMD CHECK_ELAB_FAIL

# Tools the flow needs on PATH
FLOW_TOOLS = poppy gatesyn verilator verilator_coverage slang sby yosys eqy

VERSION_CMDS = poppy --version; gatesyn --version | head -1; laypnr -version | head -1; \
               eqcheck --version | head -1; verilator --version; slang --version
