# Read by the make that builds a Verilator model, after the model's own makefile.
# The runtime's objects (verilated.o and its kin) come out the same for every
# model built with the same options, so they go through the compiler cache
# when one is installed. The model's own files would only fill the cache.
ifneq ($(shell command -v ccache),)
$(VK_GLOBAL_OBJS): OBJCACHE = ccache
endif
