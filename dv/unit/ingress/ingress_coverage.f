dv/unit/ingress/ingress_coverage.vlt
