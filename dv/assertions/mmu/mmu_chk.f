dv/assertions/mmu/wh_mmu_chk.sv
dv/assertions/mmu/wh_mmu_walks_chk.sv
dv/assertions/mmu/wh_mmu_tlb_chk.sv
dv/assertions/mmu/wh_mmu_bind.sv
