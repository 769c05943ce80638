// Item deal and completion checker bound into every engine.
bind lst_engine lst_way_check #(
    .CFG   (CFG),
    .ENGINE(ENGINE)
) u_way_check (.*);
