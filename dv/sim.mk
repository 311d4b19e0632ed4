# OPTIMIZATION
# GCC at -Os or -O2 takes over a minute on some long functions of the unit builds (80 s for one
# file of mtr_filt, 3 s at -O1), and the full-size top also runs faster at -O1 than at -Os.
OPT_FAST = -O1

# TESTBENCH OBJECTS
# Sizes and the coverage hook reach only the testbench objects, so the runtime objects of all
# builds of one kind are the same compile.
$(VK_USER_OBJS): CPPFLAGS += $(TB_CFLAGS)

# Libraries of the testbench, such as the reference model, are linked after its objects, and a
# newer library links the simulator again.
../sim: $(TB_LIBS)

# RUNTIME
# Every unit build compiles the same runtime objects, so they come from ccache after the first.
$(VK_GLOBAL_OBJS): OBJCACHE = $(CCACHE)
