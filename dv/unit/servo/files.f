dv/ref/atw_ref_pkg.sv
rtl/atw_servo_dom.v
rtl/atw_servo.v
dv/checkers/atw_servo_chk.sv
dv/unit/servo/tb_servo.sv
