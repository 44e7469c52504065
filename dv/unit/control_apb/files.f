-f dv/unit/control_common/control_benches.f
