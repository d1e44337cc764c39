rtl/pay/stg_pay.sv
