rtl/extract/rh_extract_pkg.sv
rtl/extract/rh_extract_req.sv
rtl/extract/rh_extract_beat.sv
rtl/extract/rh_extract_span.sv
rtl/extract/rh_extract_key.sv
rtl/extract/rh_extract.sv
