`verilator_config
// The report judges lines and branches under rtl only. Benches, models and
// checkers get no line or branch points, which makes their C++ smaller, and
// their cover properties still count.
coverage_off -file "*/dv/*"
