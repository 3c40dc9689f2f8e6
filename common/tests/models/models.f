# Simulation models of hard macros; testbenches only, never synthesized.
fakeram_256x128.sv
fakeram7_64x256.sv
