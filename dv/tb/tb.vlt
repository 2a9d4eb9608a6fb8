`verilator_config
no_inline -module "vhn_socket_bfm"
no_inline -module "vhn_link_bfm"
no_inline -module "vhn_global_chk"
