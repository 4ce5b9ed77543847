# read after Verilator's own makefile of the top-level model, in its build folder

# the testbench's main initial block becomes one coroutine of about 100,000 lines, with every test
# task inlined into it; the optimizer takes far longer on it than on the rest of the model, and it
# runs little, so its file is compiled at -O0, and without the precompiled header, which GCC refuses
# at another optimization level. The next largest initial block (about 50,000 lines) runs often
# enough that -O0 halves the simulation speed, so the limit lies between them.
VLT_INITIAL_OBJS := $(patsubst %.cpp,%.o,$(shell awk \
  '/^VlCoroutine .*_eval_initial.*\{$$/ {start = FNR} \
   /^}$$/ {if (start > 0 && FNR - start > 75000) long[FILENAME] = 1; start = 0} \
   END {for (f in long) print f}' $(wildcard *.cpp)))

$(VLT_INITIAL_OBJS): override OPT_FAST = -O0
$(VLT_INITIAL_OBJS): override VK_PCH_I_FAST =
