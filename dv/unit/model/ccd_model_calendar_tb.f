// Calendar cases of the reference model
dv/model/ccd_model_waivers.vlt
+incdir+dv/model
+incdir+dv/unit
rtl/ccd_pkg.sv
dv/model/ccd_gps_pkg.sv
dv/model/ccd_model_pkg.sv
dv/unit/model/ccd_model_calendar_tb.sv
