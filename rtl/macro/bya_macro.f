rtl/macro/fakeram_256x128.sv
