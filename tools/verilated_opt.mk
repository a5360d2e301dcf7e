# Read by the make that builds a Verilator model, after the model's own makefile.
# The first C++ file of a model holds the testbench's initial process, a single
# coroutine that the compiler cannot split, while the RTL that the run spends
# its time in is in the others. So the first file stays at -O0. It takes the
# plain header, because the precompiled one was built at the other level.
%__0.o: override OPT_FAST = -O0
%__0.o: override VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VM_PREFIX)__pch.h
