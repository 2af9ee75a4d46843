rtl/fmt/ura_fmt_rom_pkg.sv
rtl/fmt/ura_fmt_slot.sv
rtl/fmt/ura_fmt_pack.sv
rtl/fmt/ura_fmt.sv
