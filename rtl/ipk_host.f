rtl/ipk_pkg.sv
rtl/top/ipk_host_axil.sv
rtl/top/ipk_host.sv
