# simulator: compile and run a SystemVerilog testbench, or build a C++ harness
SIM          := poppy sim
SIM_VERILATE := poppy verilate
SIM_TOOLS    := poppy
