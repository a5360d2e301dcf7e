# Read by the make that builds a Verilator model, after the model's own makefile.
# The runtime's objects (verilated.o and its kin) come out the same for every
# model built with the same options, so they go through the compiler cache
# when one is installed. The model's own files would only fill the cache.
#
# Builds that start together would all miss the cache, so each runtime object
# is compiled under a lock named after it and its options: the first build
# fills the cache and the others wait a few seconds for it.
ifneq ($(and $(CCACHE_DIR),$(shell command -v ccache)),)
$(shell mkdir -p $(CCACHE_DIR))
$(VK_GLOBAL_OBJS): OBJCACHE = flock $(CCACHE_DIR)/$@$(OPT_GLOBAL)-$(VM_COVERAGE).lock ccache
endif
