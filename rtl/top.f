rtl/top/al_top.v
