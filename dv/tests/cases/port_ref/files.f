rtl/common/lw_rst_sync.v
dv/tests/cases/port_ref/port_ref.v
