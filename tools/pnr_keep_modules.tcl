set_opt_config -keep_module_ports 1
