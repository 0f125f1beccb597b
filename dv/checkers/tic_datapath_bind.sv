// Checker of the correction path

bind tic_datapath tic_datapath_checker u_datapath_checker (
    .clk(clk),
    .rst_n(rst_n),
    .adc_valid(adc_valid),
    .adc_data(adc_data),
    .out_valid(out_valid),
    .out_data(out_data),
    .tap_valid(tap.valid),
    .tap_clip(tap.clip),
    .tap_sample(tap.sample),
    .coef_offset(coef.offset),
    .coef_gain(coef.gain),
    .coef_skew(coef.skew),
    .offset_applied(offset_applied),
    .gain_applied(gain_applied),
    .skew_applied(skew_applied)
);
