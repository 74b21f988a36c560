-f dv/unit/dec_parse/sch_dec_parse_tb.f
dv/unit/dec_parse_rate/sch_dec_parse_rate_env_chk.sv
