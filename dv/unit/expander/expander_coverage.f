dv/unit/expander/expander_coverage.vlt
