ade_cte_top.sv
