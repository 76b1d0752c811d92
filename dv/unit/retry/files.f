dv/unit/retry/tb_retry.sv
