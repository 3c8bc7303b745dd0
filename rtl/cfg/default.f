// Default build: the defaults of rtl/pkg/mdn_cfg.svh
