dv/unit/phy_if/tb_phy_if.sv
