# Read by the generated makefile of the unit builds after its own, through -MAKEFLAGS. It sets
# the optimization of each generated file, so the unit builds pass no -O in their CFLAGS.
OPT_FAST = -O1
OPT_SLOW = -O0
OPT_GLOBAL = -O1

# stimulus files
# The initial block of a unit testbench holds its whole stimulus, and gcc can spend most of a unit
# build on it at -O1. A generated file that defines only processes of that initial block and the
# evaluation dispatchers is compiled at the level of the slow files, with their precompiled header.
# A file that also holds evaluation code of the design keeps the fast level. The files are told
# apart by content, which needs each generated file to compile on its own (--output-groups 0).
# Only STIMULUS_LEVEL=slow moves the stimulus files, and without it they keep the fast level.
ifneq ($(filter $(VM_PREFIX)_vm_classes_%,$(VM_CLASSES_FAST)),)
$(error the unit build groups its generated files, so the stimulus files cannot be told apart)
endif

define STIMULUS_FILES
FNR == 1 { if (file != "" && initial && !other) print file; file = FILENAME; initial = 0; other = 0 }
/^[A-Za-z].*\) \{$$/ {
  name = $$0; sub(/\(.*/, "", name); sub(/.* /, "", name)
  if (name ~ /___eval_initial__TOP__Vtiming/) initial = 1
  else if (name !~ /___eval_(initial|sample|ico|act|inact|nba|obs|react|postponed)$$/) other = 1
}
END { if (file != "" && initial && !other) print file }
endef

ifeq ($(STIMULUS_LEVEL),slow)
STIMULUS_OBJS := $(patsubst %.cpp,%.o,$(shell awk '$(STIMULUS_FILES)' $(addsuffix .cpp,$(VM_CLASSES_FAST))))
endif

ifneq ($(STIMULUS_OBJS),)
$(STIMULUS_OBJS): private OPT_FAST = $(OPT_SLOW)
$(STIMULUS_OBJS): private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(STIMULUS_OBJS): $(VK_PCH_H).slow.gch
endif
