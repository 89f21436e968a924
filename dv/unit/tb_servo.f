rtl/mtsu_pkg.sv
rtl/mtsu_servo_add.sv
rtl/mtsu_servo_mul.sv
rtl/mtsu_servo_hold.sv
rtl/mtsu_servo_intake.sv
rtl/mtsu_servo.sv
dv/unit/tb_servo.sv
