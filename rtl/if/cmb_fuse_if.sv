// Fuse controller to register block: BURN, pulse width, load and burn status
interface cmb_fuse_if;
  logic        burn;
  logic [15:0] pulse_width;
  logic        ready;
  logic        busy;
  logic        burning;
  logic [ 7:0] images;
  logic [ 7:0] bad_images;
  logic [ 8:0] next_word;
  logic [ 2:0] burn_result;
  logic        burn_err;
  logic        image_err;

  modport regs(
      output burn,
      output pulse_width,
      input ready,
      input busy,
      input burning,
      input images,
      input bad_images,
      input next_word,
      input burn_result,
      input burn_err,
      input image_err
  );

  modport ctrl(
      input burn,
      input pulse_width,
      output ready,
      output busy,
      output burning,
      output images,
      output bad_images,
      output next_word,
      output burn_result,
      output burn_err,
      output image_err
  );
endinterface
