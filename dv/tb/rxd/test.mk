TESTS += rxd_smoke
rxd_smoke.files := rtl/rxd.f rtl/ctl.f dv/tb/rxd/tb.f
rxd_smoke.top := tb_rxd

TESTS += rxd_smoke_rinit
rxd_smoke_rinit.files := rtl/rxd.f rtl/ctl.f dv/tb/rxd/tb.f
rxd_smoke_rinit.top := tb_rxd
rxd_smoke_rinit.random_init := cm_rxd
