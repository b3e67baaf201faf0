--top-module tb_hdr_unpack
rtl/arn_pkg.sv
rtl/arn_flit_if.sv
rtl/arn_dec_if.sv
rtl/arn_req_if.sv
rtl/arn_hdr_unpack.sv
rtl/arn_hdr_unpack_checker.sv
dv/unit/hdr_unpack/unpack_model_pkg.sv
dv/unit/hdr_unpack/tb_hdr_unpack.sv
