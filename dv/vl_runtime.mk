# Read after a verilated model's own makefile in the coverage builds

# The runtime objects (verilated.o and the like) build without the bench's
# own -CFLAGS and at one level. Their compile line is then the same in every
# build folder, so the compiler cache gives each model the first build's
# objects instead of a compile per bench, size and level.
$(VK_GLOBAL_OBJS): override VM_USER_CFLAGS :=
$(VK_GLOBAL_OBJS): override OPT_GLOBAL := -O1

# The bench's own sources build at USER_OPT when the build gives one
ifdef USER_OPT
$(VK_USER_OBJS): override OPT_FAST := $(USER_OPT)
endif
