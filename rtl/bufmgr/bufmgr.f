rtl/bufmgr/fl_buf_banks.sv
rtl/bufmgr/fl_buf_free.sv
rtl/bufmgr/fl_buf_quota.sv
rtl/bufmgr/fl_buf_release.sv
rtl/bufmgr/fl_bufmgr.sv
