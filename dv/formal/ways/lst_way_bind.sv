// Way binding checker bound into every engine.
bind lst_engine lst_way_check #(.CFG(CFG)) u_way_check (.*);
