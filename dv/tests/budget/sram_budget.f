-f rtl/mdn_ftl.f
-f rtl/macro_models.f
dv/tests/budget/tb_sram_budget.sv
