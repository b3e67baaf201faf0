--top-module arn_range_matcher_tb
rtl/arn_pkg.sv
rtl/arn_table_if.sv
rtl/arn_req_if.sv
rtl/arn_xlat_if.sv
rtl/arn_epoch_if.sv
rtl/arn_dec_if.sv
rtl/arn_rate_if.sv
rtl/arn_src_check.sv
rtl/arn_addr_translate.sv
rtl/arn_range_matcher.sv
rtl/arn_addr_translate_checker.sv
rtl/arn_range_matcher_checker.sv
dv/unit/range_matcher/arn_decision_model_pkg.sv
dv/unit/range_matcher/arn_range_matcher_env.sv
dv/unit/range_matcher/arn_range_matcher_tb.sv
