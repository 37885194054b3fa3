${GW_ROOT}/dv/sva/gw_owner_sva.sv
${GW_ROOT}/dv/sva/gw_rename_sva.sv
${GW_ROOT}/dv/sva/gw_rob_sva.sv
${GW_ROOT}/dv/sva/gw_top_sva.sv
${GW_ROOT}/dv/sva/gw_sva_bind.sv
