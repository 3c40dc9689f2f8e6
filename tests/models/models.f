# Simulation models of hard macros; testbenches only, never synthesized. The macro models are
# common to every block of the project.
../../common/tests/models/fakeram_256x128.sv
