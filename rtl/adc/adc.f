rtl/adc/bol_adc_fifo.v
rtl/adc/bol_adc_gear.v
rtl/adc/bol_adc_iqimg.v
rtl/adc/bol_adc_corr.v
rtl/adc/bol_adc_agc.v
rtl/adc/bol_adc_hb.v
rtl/adc/bol_adc.v
