# Property modules bound into the RTL in every Verilator bench (the same properties that
# formal/*.sby proves). Paths relative to this folder.
