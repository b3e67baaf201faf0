rtl/arn_owner_track.sv
formal/arn_formal_tracker_pkg.sv
formal/arn_formal_tracker_list.sv
formal/arn_formal_tracker_place.sv
formal/arn_formal_tracker_owner.sv
formal/arn_formal_tracker.sv
