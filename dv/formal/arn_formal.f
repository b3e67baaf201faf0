formal/arn_formal_pkg.sv
formal/arn_formal_source.sv
formal/arn_formal_subordinate.sv
formal/arn_formal_sink.sv
formal/arn_formal_table.sv
formal/arn_formal_rate.sv
formal/arn_formal_env.sv
formal/arn_formal_follow.sv
rtl/arn_owner_track.sv
