rtl/common/cbp_pkg.sv
rtl/msg/cbp_rotator.sv
dv/unit/rotator/tb_rotator.vlt
dv/unit/rotator/tb_rotator.sv
