--top-module tb_ram_macro
+define+ARN_ASAP7_MACROS
rtl/arn_ram_1r1w.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_64x64.sv
dv/unit/ram_macro/ram_macro_case.sv
dv/unit/ram_macro/tb_ram_macro.sv
