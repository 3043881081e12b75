# Read by the generated makefile of the tb_top builds after its own, through -MAKEFLAGS. It sets
# the optimization of each generated file, so the top-level builds pass no -O in their CFLAGS.
OPT_FAST = -O1
OPT_SLOW = -O0
OPT_GLOBAL = -O1

# test task files
# The processes of the tb_top initial block hold every test task, and gcc took over an hour on
# them at -O1. They are compiled at the level of the slow files, with the precompiled header of
# the slow files, because a header built at another level is not used. The files are found by
# content, which needs each generated file to compile on its own (--output-groups 0).
ifneq ($(filter $(VM_PREFIX)_vm_classes_%,$(VM_CLASSES_FAST)),)
$(error the tb_top build groups its generated files, so the test task files cannot be told apart)
endif

TEST_TASK_OBJS := $(patsubst %.cpp,%.o,$(shell grep -l '^VlCoroutine $(VM_PREFIX)_tb_top___eval_initial__TOP__tb_top__Vtiming.*{$$' \
  $(addsuffix .cpp,$(VM_CLASSES_FAST))))

ifeq ($(TEST_TASK_OBJS),)
$(error no generated file holds the tb_top initial block)
endif

$(TEST_TASK_OBJS): private OPT_FAST = $(OPT_SLOW)
$(TEST_TASK_OBJS): private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
$(TEST_TASK_OBJS): $(VK_PCH_H).slow.gch
