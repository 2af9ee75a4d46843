rtl/fmt/ura_fmt.sv
