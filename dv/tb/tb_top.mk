# The initial process of the bench is one coroutine of over 100,000 lines,
# which takes most of the build at -O1 and runs no faster for it, so its file
# is compiled without optimization. gcc refuses the precompiled header that
# was made at -O1 there, so that file reads the plain header.

# Without module inlining (dv/mutants/run.py) the process is in the file of
# tb_top, and the first file of the root module holds hot trigger code.
ifneq ($(wildcard $(VM_PREFIX)_tb_top__0.cpp),)
INITIAL_OBJECT := $(VM_PREFIX)_tb_top__0.o
else
INITIAL_OBJECT := $(VM_PREFIX)___024root__0.o
endif

$(INITIAL_OBJECT): override OPT_FAST := -O0
$(INITIAL_OBJECT): VK_PCH_I_FAST := $(CFG_CXXFLAGS_PCH_I) $(VM_PREFIX)__pch.h
