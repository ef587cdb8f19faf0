+incdir+rtl/include
rtl/common/omr_qp_notice.v
dv/assertions/omr_qp_notice_chk.sv
dv/tests/unit/qp_notice/tb_qp_notice.sv
