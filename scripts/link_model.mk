# ============================================================================
# link_model.mk : compile and link one testbench against a brn_top model
# ============================================================================

# Run in the model folder, where the generated makefile gives the flags.
include Vbrn_top.mk

.PHONY: objects
objects: $(VM_PREFIX)__ALL.a $(VK_GLOBAL_OBJS) $(VK_USER_OBJS)

ifneq ($(NAME),)
$(NAME).o: $(SOURCE)
	$(OBJCACHE) $(CXX) $(OPT_FAST) $(CXXFLAGS) $(CPPFLAGS) -c -o $@ $<

$(OUTPUT): $(NAME).o $(addsuffix .o,$(HARNESS)) $(VK_GLOBAL_OBJS) $(VM_PREFIX)__ALL.a
	$(LINK) $(LDFLAGS) $^ $(LOADLIBES) $(LDLIBS) $(LIBS) $(SC_LIBS) -o $@
endif
